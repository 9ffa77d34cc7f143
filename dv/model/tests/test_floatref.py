# ----------------------------------------------------------------------------
# test_floatref.py: checks of the floating-point references
# ----------------------------------------------------------------------------
import itertools
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import constellation as cst  # noqa: E402
from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402

CLIP = 64.0


# ----------------------------------------------------------------------------
# Independent helpers
# ----------------------------------------------------------------------------
def literal_children(c, r, b, count):
    """Schnorr-Euchner list written out step by step."""
    top = (1 << b) - 1
    k = -(1 << b)
    while not (2 * k * r <= c < 2 * (k + 1) * r):
        k += 1
        if k > (1 << b):
            break
    a0 = min(max(2 * k + 1, -top), top)
    delta = 1 if c >= r * a0 else -1
    out = [a0]
    step = 1
    while len(out) < min(count, top + 1):
        for candidate in (a0 + 2 * step * delta, a0 - 2 * step * delta):
            if abs(candidate) <= top and len(out) < count:
                out.append(candidate)
        step += 1
    return out


def all_symbol_vectors(nss, mod_bits):
    grids = []
    for b in mod_bits:
        lv = cst.levels(b)
        grids.append([(re, im) for re in lv for im in lv])
    return list(itertools.product(*grids))


def brute_max_log(h, y, n0, nss, mod_bits):
    """Max-log LLRs over every symbol vector, natural order per stream."""
    vectors = all_symbol_vectors(nss, mod_bits)
    n = y.shape[0]
    x = np.zeros((len(vectors), fr.NSS_MAX), dtype=complex)
    bits = np.zeros((len(vectors), fr.NSS_MAX, fr.BITS_MAX), dtype=int)
    for index, vector in enumerate(vectors):
        for s, (re, im) in enumerate(vector):
            x[index, s] = cst.step(mod_bits[s]) * (re + 1j * im)
            bits[index, s, : 2 * mod_bits[s]] = cst.stream_bits(np.array(re), np.array(im), mod_bits[s])
    metric = np.stack([fr.mmse_metric(h, y, n0, np.broadcast_to(v, (n, fr.NSS_MAX))) for v in x], axis=1)
    llr = np.zeros((n, fr.NSS_MAX, fr.BITS_MAX))
    for s in range(nss):
        for j in range(2 * mod_bits[s]):
            zero = bits[:, s, j] == 0
            l0 = metric[:, zero].min(axis=1)
            l1 = metric[:, ~zero].min(axis=1)
            llr[:, s, j] = (l1 - l0) / n0
    return llr, metric


def triangular_metric(qr, yp, levels_pos):
    """``||y' - R~ a||^2`` with ``a`` in position order."""
    a = levels_pos[..., 0] + 1j * levels_pos[..., 1]
    return np.sum(np.abs(yp[:, None, :] - np.einsum("nij,nsj->nsi", qr.rt, a)) ** 2, axis=-1)


CHANNEL_CASES = [
    ("iid", 1),
    ("iid", 2),
    ("iid", 3),
    ("iid", 4),
    ("corr0p9", 4),
    ("corr0p5", 2),
    ("rank1", 2),
    ("rank1", 4),
    ("rank2", 3),
    ("rank3", 4),
    ("nearsing", 2),
    ("nearsing", 4),
]


# ----------------------------------------------------------------------------
# Constellation
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("b", range(1, 7))
def test_constellation_tables(b):
    lv = cst.levels(b)
    assert len(lv) == 1 << b
    assert np.all(np.diff(lv) == 2) and lv[0] == -lv[-1]
    energy = np.mean(np.abs(cst.symbols(lv[:, None], lv[None, :], b)) ** 2)
    assert energy == pytest.approx(1.0, abs=1e-12)

    labels = cst.gray_label(lv, b)
    assert sorted(labels.tolist()) == list(range(1 << b))
    assert np.all(np.bitwise_count(labels[1:] ^ labels[:-1]) == 1)

    re, im = np.meshgrid(lv, lv, indexing="ij")
    bits = cst.stream_bits(re, im, b)
    assert bits.shape == re.shape + (2 * b,)
    back_re, back_im = cst.map_bits_to_levels(bits, b)
    assert np.array_equal(back_re, re) and np.array_equal(back_im, im)


def test_natural_bit_order():
    # 16-QAM level +3 has index 3, label 0b10
    bits = cst.stream_bits(np.array(3), np.array(-3), 2)
    assert bits.tolist() == [1, 0, 0, 0]
    bits = cst.stream_bits(np.array(-1), np.array(1), 2)
    assert bits.tolist() == [0, 1, 1, 1]


# ----------------------------------------------------------------------------
# Sorted MMSE QR
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("channel,nss", CHANNEL_CASES)
def test_qr(channel, nss):
    name = f"{channel}_16qam_{nss}ss_10db"
    stim = gen.generate(name, 400)
    mods = [2, 1, 3, 4][:nss]
    qr = fr.sorted_mmse_qr(stim.h, stim.n0, nss, mods)
    errors = fr.qr_errors(qr)
    assert errors["unitary"] < 1e-12
    assert errors["lower"] == 0.0
    assert errors["diag_imag"] == 0.0
    assert errors["diag_min"] > 0.0
    assert errors["product"] < 1e-12

    first = fr.NSS_MAX - nss
    assert np.all(qr.perm[:, :first] == np.arange(nss, fr.NSS_MAX))
    assert np.all(np.sort(qr.perm, axis=1) == np.arange(fr.NSS_MAX))
    norms = np.linalg.norm(np.take_along_axis(stim.h, qr.perm[:, None, :], axis=2), axis=1)
    assert np.all(np.diff(norms[:, first:], axis=1) >= 0)
    assert np.all(qr.extended[:, :4, :first] == 0)
    assert np.all(qr.pos_bits[:, first:] == np.array(mods)[qr.perm[:, first:]])

    # metric identity over random symbol vectors
    rng = np.random.default_rng(7)
    yp = np.einsum("nij,nj->ni", qr.q1h, stim.y)
    const = np.sum(np.abs(stim.y) ** 2, axis=1) - np.sum(np.abs(yp) ** 2, axis=1)
    levels = gen.random_levels(rng, 400, nss, mods)
    x = gen.symbols_of(levels, nss, mods)
    levels_pos = np.take_along_axis(levels, qr.perm[:, :, None], axis=1)
    reduced = triangular_metric(qr, yp, levels_pos[:, None])[:, 0]
    full = fr.mmse_metric(stim.h, stim.y, stim.n0, x)
    assert np.allclose(reduced + const, full, rtol=1e-9, atol=1e-9)


def test_near_singular_regularized():
    stim = gen.generate("nearsing_64qam_4ss_40db", 200)
    qr = fr.sorted_mmse_qr(stim.h, stim.n0, 4, 3)
    diag = np.diagonal(qr.r, axis1=1, axis2=2).real
    assert np.all(diag >= np.sqrt(stim.n0) * (1 - 1e-12))


# ----------------------------------------------------------------------------
# K-best invariants
# ----------------------------------------------------------------------------
INVARIANT_CASES = [
    ("iid_64qam_4ss_20db", 8, 2),
    ("iid_256qam_4ss_26db", 16, 2),
    ("iid_16qam_4ss_12db", 6, 3),
    ("corr0p7_64qam_3ss_22db", 5, 0),
    ("rank2_16qam_3ss_15db", 4, 1),
    ("iid_4096qam_2ss_40db", 16, 0),
    ("iid_qpsk_4ss_5db", 3, 4),
]


@pytest.mark.parametrize("name,k,m", INVARIANT_CASES)
def test_kbest_invariants(name, k, m):
    stim = gen.generate(name, 300)
    scn = stim.scenario
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits, k, m, CLIP, trace=True)
    kbest_layers = [t for t in det.trace if t["kind"] == "kbest"]
    assert len(det.trace) == 2 * scn.nss
    assert len(kbest_layers) == 2 * scn.nss - m

    for layer in kbest_layers:
        p, axis = layer["position"], layer["axis"]
        for v in range(0, 300, 7):
            r = det.qr.rt[v, p, p].real
            b = int(det.qr.pos_bits[v, p])
            count = layer["children"].shape[-1]
            for parent in range(layer["parents"]):
                if not layer["cand_valid"][v, parent, 0]:
                    continue
                increments = layer["cand_ped"][v, parent] - layer["cand_ped"][v, parent, 0]
                valid = layer["child_valid"][v, parent]
                assert np.all(np.diff(increments[valid]) >= -1e-9)
                listed = layer["children"][v, parent][valid].tolist()
                assert len(listed) == min(count, 1 << b)
                assert len(set(listed)) == len(listed)
                assert all(abs(a) <= (1 << b) - 1 and a % 2 for a in listed)
                assert r > 0

            candidates = []
            for parent in range(layer["parents"]):
                for rank in range(layer["children"].shape[-1]):
                    if layer["cand_valid"][v, parent, rank]:
                        candidates.append((layer["cand_ped"][v, parent, rank], parent, rank))
            expected = sorted(candidates)[:k]
            kept = [
                (layer["ped"][v, i], int(layer["parent"][v, i]), int(layer["rank"][v, i]))
                for i in range(layer["ped"].shape[1])
                if layer["valid"][v, i]
            ]
            assert kept == expected

    path = det.candidates.ped_path
    valid = det.candidates.valid
    assert np.all(np.diff(path, axis=2)[valid] >= 0)

    # final PEDs equal the triangular metric of the decided levels
    metric = triangular_metric(det.qr, det.yp, det.candidates.levels)
    assert np.allclose(metric[valid], det.candidates.ped[valid], rtol=1e-9, atol=1e-9)


@pytest.mark.parametrize("k,m", [(4, 3), (6, 0), (3, 6), (16, 1)])
def test_mixed_modulation_invariants(k, m):
    stim = gen.generate("iid_qpsk_3ss_15db", 500)
    rng = np.random.default_rng(k * 10 + m)
    mods = [3, 1, 2]
    levels = gen.random_levels(rng, 500, 3, mods)
    y = np.einsum("nrs,ns->nr", stim.h, gen.symbols_of(levels, 3, mods))
    y = y + gen.complex_normal(rng, (500, 4), stim.n0)
    det = fr.kbest_detect(stim.h, y, stim.n0, 3, mods, k, m, CLIP, trace=True)
    cands = det.candidates
    assert np.all(np.diff(cands.ped_path, axis=2)[cands.valid] >= 0)
    metric = triangular_metric(det.qr, det.yp, cands.levels)
    assert np.allclose(metric[cands.valid], cands.ped[cands.valid], rtol=1e-9, atol=1e-9)
    for layer in det.trace:
        if layer["kind"] != "kbest":
            continue
        for v in range(0, 500, 11):
            candidates = [
                (layer["cand_ped"][v, parent, rank], parent, rank)
                for parent in range(layer["parents"])
                for rank in range(layer["children"].shape[-1])
                if layer["cand_valid"][v, parent, rank]
            ]
            kept = [
                (layer["ped"][v, i], int(layer["parent"][v, i]), int(layer["rank"][v, i]))
                for i in range(layer["ped"].shape[1])
                if layer["valid"][v, i]
            ]
            assert kept == sorted(candidates)[:k]
    for s, b in enumerate(mods):
        assert np.all(np.abs(det.levels[:, s, :]) <= (1 << b) - 1)
        assert np.all(det.hard[:, s, 2 * b :] == 0) and np.all(det.llr[:, s, 2 * b :] == 0)
    assert np.all(det.hard[:, 3] == 0)


@pytest.mark.parametrize(
    "name,k,m",
    [("iid_64qam_4ss_18db", 8, 2), ("iid_256qam_4ss_24db", 16, 2), ("corr0p9_16qam_4ss_22db", 6, 3), ("iid_qpsk_2ss_0db", 2, 4)],
)
def test_llr_sign_matches_hard_decision(name, k, m):
    stim = gen.generate(name, 2000)
    scn = stim.scenario
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits, k, m, CLIP)
    used = det.llr[:, : scn.nss, : 2 * scn.mod_bits]
    hard = det.hard[:, : scn.nss, : 2 * scn.mod_bits]
    assert np.all(used[hard == 0] >= 0) and np.all(used[hard == 1] <= 0)
    assert np.mean(hard != stim.bits[:, : scn.nss, : 2 * scn.mod_bits]) < 0.2


@pytest.mark.parametrize("name", ["iid_64qam_1ss_5db", "iid_4096qam_1ss_30db", "corr0p9_16qam_2ss_0db"])
def test_enumeration_matches_literal_order(name):
    stim = gen.generate(name, 200)
    scn = stim.scenario
    k = 16
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits, k, 0, CLIP, trace=True)
    first = det.trace[0]
    p = first["position"]
    for v in range(200):
        r = det.qr.rt[v, p, p].real
        c = det.yp[v, p].real
        expected = literal_children(c, r, scn.mod_bits, k)
        listed = first["children"][v, 0][first["child_valid"][v, 0]].tolist()
        assert listed == expected
        nearest = sorted(cst.levels(scn.mod_bits).tolist(), key=lambda a: (c - r * a) ** 2)[: len(listed)]
        assert sorted(listed) == sorted(nearest)

    # far outside the range the list starts at the clamped edge
    children, valid = fr.enumerate_children(np.array([[100.0, -100.0]]), np.array([[1.0]]), np.array([[7]]), 8)
    assert children[0, 0].tolist() == [7, 5, 3, 1, -1, -3, -5, -7]
    assert children[0, 1].tolist() == [-7, -5, -3, -1, 1, 3, 5, 7]
    assert np.all(valid)


# ----------------------------------------------------------------------------
# Full coverage against exhaustive search
# ----------------------------------------------------------------------------
FULL_CASES = [
    ("iid_qpsk_1ss_m2db", 2),
    ("iid_16qam_1ss_6db", 4),
    ("iid_64qam_1ss_12db", 8),
    ("corr0p9_64qam_1ss_12db", 8),
    ("iid_qpsk_2ss_2db", 16),
    ("corr0p9_qpsk_2ss_2db", 16),
    ("rank1_qpsk_2ss_5db", 16),
    ("nearsing_qpsk_2ss_5db", 16),
]


@pytest.mark.parametrize("name,k", FULL_CASES)
def test_full_coverage_equals_exhaustive(name, k):
    stim = gen.generate(name, 2000)
    scn = stim.scenario
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits, k, 0, CLIP)
    hard, levels, _ = fr.exhaustive_search(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits)
    assert np.array_equal(det.hard, hard)
    assert np.array_equal(det.levels, levels)
    # the case must not be trivial
    assert np.any(hard != stim.bits)


def test_mixed_modulation_stream_order():
    stim = gen.generate("iid_qpsk_2ss_8db", 1000)
    rng = np.random.default_rng(11)
    mods = [1, 2]
    levels = gen.random_levels(rng, 1000, 2, mods)
    x = gen.symbols_of(levels, 2, mods)
    y = np.einsum("nrs,ns->nr", stim.h, x) + gen.complex_normal(rng, (1000, 4), stim.n0)
    det = fr.kbest_detect(stim.h, y, stim.n0, 2, mods, 64, 0, CLIP)
    hard, _, _ = fr.exhaustive_search(stim.h, y, stim.n0, 2, mods)
    assert np.array_equal(det.hard, hard)
    llr, _ = brute_max_log(stim.h, y, stim.n0, 2, mods)
    assert np.allclose(det.llr, llr, rtol=1e-9, atol=1e-7)
    assert np.all(det.hard[:, 0, 2:] == 0) and np.all(det.hard[:, 1, 4:] == 0)


@pytest.mark.parametrize("name,k", [("iid_16qam_1ss_8db", 16), ("corr0p5_qpsk_2ss_3db", 16)])
def test_full_leaf_list_gives_exact_max_log(name, k):
    stim = gen.generate(name, 500)
    scn = stim.scenario
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits, k, 0, CLIP)
    llr, _ = brute_max_log(stim.h, stim.y, stim.n0, scn.nss, [scn.mod_bits] * scn.nss)
    assert np.allclose(det.llr, llr, rtol=1e-9, atol=1e-7)


# ----------------------------------------------------------------------------
# Directed cases
# ----------------------------------------------------------------------------
def one_stream_qpsk(c, n0):
    """Channel and vector with r~ = 1 and father term ``c`` for one QPSK stream."""
    r = np.sqrt(2.0)
    h = np.zeros((1, 4, 4), dtype=complex)
    h[0, 0, 0] = np.sqrt(r**2 - n0)
    y = np.zeros((1, 4), dtype=complex)
    y[0, 0] = c * r / h[0, 0, 0].real
    return h, y


@pytest.mark.parametrize("n0", [1.0, 0.5])
def test_hand_checked_zf_llr(n0):
    h, y = one_stream_qpsk(0.3 + 0.1j, n0)
    det = fr.kbest_detect(h, y, n0, 1, 1, 2, 1, CLIP)
    assert det.qr.rt[0, 3, 3].real == pytest.approx(1.0)
    assert det.yp[0, 3] == pytest.approx(0.3 + 0.1j)
    # Im is zero-forcing: 0.81 for +1 against 1.21 for -1
    assert det.llr[0, 0, 1] * n0 == pytest.approx(-0.40, abs=1e-12)
    assert abs(det.llr[0, 0, 1] * n0) != pytest.approx(1.21)
    # Re is K-best with both levels kept
    assert det.llr[0, 0, 0] * n0 == pytest.approx(0.49 - 1.69, abs=1e-12)
    assert det.hard[0, 0, :2].tolist() == [1, 1]


def test_tie_keeps_lower_rank_and_absent_counter_hypothesis():
    h, y = one_stream_qpsk(0.0 + 0.5j, 1.0)
    det = fr.kbest_detect(h, y, 1.0, 1, 1, 1, 0, CLIP, trace=True)
    first = det.trace[0]
    assert first["children"][0, 0].tolist() == [1]
    assert first["cand_ped"][0, 0, 0] == pytest.approx(1.0)
    assert det.levels[0, 0].tolist() == [1, 1]
    assert det.llr[0, 0, :2].tolist() == [-CLIP, -CLIP]

    det = fr.kbest_detect(h, y, 1.0, 1, 1, 2, 0, CLIP, trace=True)
    assert det.trace[0]["cand_ped"][0, 0].tolist() == pytest.approx([1.0, 1.0])
    assert det.trace[0]["children"][0, 0].tolist() == [1, -1]
    assert det.levels[0, 0, 0] == 1
    assert det.llr[0, 0, 0] == pytest.approx(0.0)


@pytest.mark.parametrize("b", [2, 3, 6])
def test_all_zero_forcing(b):
    stim = gen.generate(f"iid_{cst.NAMES[b]}_1ss_{3 * b}db", 300)
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, 1, b, 4, 2, CLIP)
    assert det.candidates.ped.shape[1] == 1
    r = det.qr.rt[:, 3, 3].real
    lv = cst.levels(b)
    for axis, part in ((0, det.yp[:, 3].real), (1, det.yp[:, 3].imag)):
        inc = (part[:, None] - r[:, None] * lv) ** 2
        a0 = np.clip(2 * np.floor(part / (2 * r)) + 1, -lv[-1], lv[-1]).astype(int)
        assert np.array_equal(det.levels[:, 0, axis], a0)
        inc0 = (part - r * a0) ** 2
        labels = cst.gray_label(lv, b)
        label0 = cst.gray_label(a0, b)
        for j in range(b):
            shift = b - 1 - j
            differ = ((labels[None, :] >> shift) & 1) != ((label0[:, None] >> shift) & 1)
            penalty = np.min(np.where(differ, inc, np.inf), axis=1) - inc0
            sign = np.where((label0 >> shift) & 1, -1.0, 1.0)
            assert np.allclose(det.llr[:, 0, axis * b + j], sign * penalty / stim.n0, atol=1e-9)


def test_high_snr_decisions_are_error_free():
    stim = gen.generate("iid_16qam_4ss_40db", 2000)
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, 4, 2, 8, 2, CLIP)
    assert np.mean(det.hard != stim.bits) < 1e-4


# ----------------------------------------------------------------------------
# Generator
# ----------------------------------------------------------------------------
def test_generator_is_seeded_by_name():
    one = gen.generate("iid_64qam_4ss", 50)
    two = gen.generate("iid_64qam_4ss", 50)
    other = gen.generate("iid_64qam_3ss", 50)
    assert one.seed == gen.seed_of("iid_64qam_4ss")
    assert np.array_equal(one.y, two.y) and np.array_equal(one.h_int, two.h_int)
    assert not np.allclose(one.h, other.h)


def test_generator_statistics():
    stim = gen.generate("iid_256qam_4ss_20db", 20000)
    assert stim.n0 == pytest.approx(0.01)
    assert np.mean(np.abs(stim.h) ** 2) == pytest.approx(1.0, rel=0.02)
    assert np.mean(np.abs(stim.x) ** 2) == pytest.approx(1.0, rel=0.02)
    noise = stim.y - np.einsum("nrs,ns->nr", stim.h, stim.x)
    assert np.mean(np.abs(noise) ** 2) == pytest.approx(stim.n0, rel=0.03)

    corr = gen.generate("corr0p8_qpsk_4ss", 20000)
    rx = np.einsum("nis,njs->ij", corr.h, np.conj(corr.h)) / (20000 * 4)
    assert np.allclose(rx, gen.exponential_correlation(4, 0.8), atol=0.03)


@pytest.mark.parametrize("rank,nss", [(1, 2), (1, 4), (2, 4), (3, 4)])
def test_rank_deficient_channels(rank, nss):
    stim = gen.generate(f"rank{rank}_qpsk_{nss}ss", 100)
    assert np.all(np.linalg.matrix_rank(stim.h[:, :, :nss]) == rank)


def test_near_singular_channels():
    stim = gen.generate("nearsing_16qam_3ss", 100)
    s = np.linalg.svd(stim.h[:, :, :3], compute_uv=False)
    assert np.allclose(s[:, -1] / s[:, -2], 1e-3)


def test_quantization():
    values = np.array([0.5, -0.5, 7.99, 9.0, -9.0, 1e-4 + 2.0j])
    q = gen.quantize(values)
    assert q[:, 0].tolist() == [2048, -2048, 32727, 32767, -32768, 0]
    assert q[5, 1] == 8192
    assert gen.quantize_n0(1.0) == 1 << 24
    stim = gen.generate("iid_64qam_4ss", 100)
    assert stim.h_int.dtype.kind == "i" and stim.h_int.shape == (100, 4, 4, 2)
    error = gen.dequantize(stim.h_int) - stim.h
    assert np.max(np.abs(error.real)) <= 2.0**-13 and np.max(np.abs(error.imag)) <= 2.0**-13
    assert stim.n0_int == round(stim.n0 * 2**24)


def test_scenario_names():
    scn = gen.parse("corr0p7_16qam_3ss_20db")
    assert (scn.channel, scn.rho, scn.mod_bits, scn.nss, scn.snr_db) == ("corr", 0.7, 2, 3, 20.0)
    assert gen.parse("iid_qpsk_1ss_m3db").snr_db == -3.0
    with pytest.raises(ValueError):
        gen.parse("iid_64qam_5ss")
