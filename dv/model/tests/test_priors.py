# ----------------------------------------------------------------------------
# test_priors.py: a priori input of the fixed and floating-point models
# ----------------------------------------------------------------------------
import itertools
import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import constellation as cst  # noqa: E402
from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import fixed_qrd as fq  # noqa: E402
from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402

PED_MAX = (1 << 18) - 1
LIMIT = 127


# ----------------------------------------------------------------------------
# Independent helpers
# ----------------------------------------------------------------------------
def plain_gain(n0, llr_scale):
    exponent = n0.bit_length() - 1
    factor = ((1 << (exponent + 16)) // n0) * llr_scale
    return (1 << 18) - 1 if factor == 0 else min((1 << 18) - 1, (1 << 32) // factor)


def plain_pairs(priors, gain, label_map, label_inv, bits, llr_w=8):
    """(P, h) of the 2B natural bits of one stream of one vector."""
    limit = (1 << (llr_w - 1)) - 1
    out = []
    for natural in range(2 * bits):
        sources = [k for k in range(12) if label_map[k] == natural]
        value = 0
        if sources:
            k = sources[0]
            value = max(int(priors[k]), -limit)
            value = -value if label_inv[k] else value
        out.append(((abs(value) * gain + 128) >> 8, 1 if value < 0 else 0))
    return out


def plain_llr(diff, factor, limit=LIMIT):
    mag = min((abs(diff) * factor + (1 << 23)) >> 24, limit)
    return mag if diff > 0 else -mag


def batch(name, n, k, m, **options):
    stim = gen.generate(name, n)
    scn = stim.scenario
    sigma, _, _ = fd.noise_terms(stim.n0_int)
    entry = fq.qr_entry(stim.h_int, scn.nss, [scn.mod_bits - 1] * 4, sigma)
    meta = fd.uniform_meta(n, scn.nss, k, m, stim.n0_int, **options)
    return stim, entry, meta


def run(meta, entry, stim, **extra):
    return fd.detect({**meta, **extra}, entry, entry["qh"], stim.y_int)


def same_records(a, b):
    return all(np.array_equal(a[key], b[key]) for key in ("llr", "hard", "sat_count", "clip_count"))


# ----------------------------------------------------------------------------
# Gain and pairs
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "n0,llr_scale", [(256, 16), (16, 1), (16, 255), (0xFFFFFFFF, 255), (1000, 0), (167772, 16), (17, 3)]
)
def test_prior_gain(n0, llr_scale):
    assert fd.prior_gain(n0, llr_scale) == plain_gain(n0, llr_scale)


def test_reset_gain_is_4096():
    assert fd.prior_gain(256, 16) == 4096


def test_pairs_follow_label_map_inversion_and_limit():
    rng = np.random.default_rng(gen.seed_of("pairs_map_inv"))
    n = 200
    stim, entry, meta = batch("iid_16qam_3ss_20db", n, 4, 1)
    meta["label_map"] = rng.integers(0, 16, (n, 12))
    meta["label_inv"] = rng.integers(0, 2, (n, 12))
    meta["priors"] = gen.random_priors(rng, n)
    meta["gain"] = rng.integers(0, 1 << 18, n)
    cost, hard = fd.prior_pairs(meta, entry, 8)
    for v in range(n):
        for position in range(4):
            bits = int(entry["mods"][v, position]) + 1
            active = position >= 4 - 3
            want = [(0, 0)] * 12
            if active:
                stream = int(entry["perm"][v, position])
                got = plain_pairs(meta["priors"][v, stream], int(meta["gain"][v]), meta["label_map"][v],
                                  meta["label_inv"][v], bits)
                want[: len(got)] = got
            assert list(zip(cost[v, position].tolist(), hard[v, position].tolist())) == want


def test_priors_outside_the_llr_range_are_refused():
    stim, entry, meta = batch("iid_qpsk_2ss_6db", 4, 2, 0)
    priors = np.zeros((4, 4, 12), dtype=np.int64)
    priors[1, 0, 3] = 128
    with pytest.raises(ValueError):
        run(meta, entry, stim, priors=priors, gain=np.full(4, 4096))


# ----------------------------------------------------------------------------
# Hand-checked case
# ----------------------------------------------------------------------------
def hand_case(prior_im):
    # r~ = 10 y LSB, c = (3, 1) y LSB, N0 = 16, G = 4096 (16 PED units per LSB).
    # Candidates (1, 1) PED 130 and (-1, 1) PED 250, Im penalty 40.
    lattice = {
        "perm": np.array([[1, 2, 3, 0]]),
        "mods": np.array([[0, 0, 0, 0]]),
        "rdiag": np.array([[64, 64, 64, 640]]),
        "roff": np.zeros((1, 6, 2), dtype=np.int64),
    }
    priors = np.zeros((1, 4, 12), dtype=np.int64)
    priors[0, 0, :2] = [3, prior_im]
    out = {}
    for ext in (0, 1):
        meta = fd.uniform_meta(1, 1, 2, 1, 16, priors=priors, ext=ext)
        c = np.zeros((1, 4, 2), dtype=np.int64)
        c[0, 3] = [192, 64]
        meta = fd.with_pairs(meta, lattice)
        surv = fd.root(c, 2)
        for index in range(1, 5):
            surv, _ = fd.stage(meta, lattice, surv, index)
        out[ext] = (fd.llr(meta, lattice, surv, 8), surv)
    return out


def test_hand_case_with_agreeing_priors():
    # Re P 48, Im P 32 against bit 1: totals 210 and 282, Im band 40 - 32 = 8.
    # Re d = -72 (-4.5 rounds to -5), extrinsic -120 (-8). Im d = 210 - 218 =
    # -8 (-0.5 rounds to -1), extrinsic 178 - 218 = -40 (-3).
    out = hand_case(2)
    result, surv = out[0]
    assert surv["prior"][0].tolist() == [80, 32]
    assert surv["band"][0, 0, 3, 1, 0] == 8
    assert result["llr"][0, 0, :2].tolist() == [-5, -1]
    assert out[1][0]["llr"][0, 0, :2].tolist() == [-8, -3]
    for ext in (0, 1):
        assert out[ext][0]["hard"][0, 0, :2].tolist() == [1, 1]


def test_hand_case_with_a_contrary_zero_forcing_prior():
    # Im P 64: totals 242 and 314, Im band 40 - 64 = -24, so the flipped
    # hypothesis 218 lies below every total and the hard bit follows d = +24
    # (1.5 rounds to 2) against the best candidate's own Im bit.
    out = hand_case(4)
    result, surv = out[0]
    assert surv["band"][0, 0, 3, 1, 0] == -24
    assert result["llr"][0, 0, :2].tolist() == [-5, 2]
    assert out[1][0]["llr"][0, 0, :2].tolist() == [-8, -3]
    for ext in (0, 1):
        assert out[ext][0]["hard"][0, 0, :2].tolist() == [1, 0]
        assert out[ext][0]["best"][0] == 0


# ----------------------------------------------------------------------------
# Zero priors and PRIOR clear
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "name,k,m",
    [("iid_64qam_4ss_20db", 8, 2), ("iid_256qam_4ss_26db", 16, 3), ("corr0p7_16qam_3ss", 5, 6),
     ("nearsing_4096qam_2ss", 4, 1), ("iid_qpsk_1ss", 2, 1)],
)
def test_zero_priors_equal_prior_clear(name, k, m):
    n = 300
    stim, entry, meta = batch(name, n, k, m, label_map=np.roll(np.arange(12), 5), label_inv=np.arange(12) % 3 == 0)
    clear = run(meta, entry, stim)
    for ext in (0, 1):
        zero = run(meta, entry, stim, priors=np.zeros((n, 4, 12), dtype=np.int64), gain=np.full(n, 1 << 17),
                   ext=np.full(n, ext))
        assert same_records(clear, zero)
        assert np.array_equal(clear["survivors"]["ped"], zero["survivors"]["ped"])
    assert same_records(clear, run(meta, entry, stim, ext=np.ones(n, dtype=np.int64)))


def test_priors_leave_the_list_unchanged():
    n = 300
    stim, entry, meta = batch("iid_64qam_4ss_20db", n, 8, 2)
    rng = np.random.default_rng(gen.seed_of("priors_list"))
    clear = run(meta, entry, stim)
    withp = run(meta, entry, stim, priors=gen.random_priors(rng, n), gain=np.full(n, 5242))
    for key in ("valid", "ped", "sym", "pen"):
        assert np.array_equal(clear["survivors"][key], withp["survivors"][key])
    assert not np.array_equal(clear["llr"], withp["llr"])


# ----------------------------------------------------------------------------
# Hard decisions and the saturation rule
# ----------------------------------------------------------------------------
def wide_differences(meta, entry, result, llr_w=8):
    """L1 - L0 per natural bit from unclamped sums of the model's own list."""
    meta = fd.with_pairs(meta, entry, llr_w)
    surv = result["survivors"]
    n, width = surv["ped"].shape
    cost, hard = meta["pair_cost"], meta["pair_hard"]
    prior = np.zeros((n, width), dtype=np.int64)
    labels = {}
    for position in range(4):
        bits = entry["mods"][:, position] + 1
        for axis in (0, 1):
            label = cst.axis_bits(surv["sym"][:, :, position, axis], bits[:, None], 6).astype(np.int64)
            labels[position, axis] = label
            for j in range(6):
                natural = np.minimum(axis * bits + j, 11)
                p = cost[np.arange(n), position, natural][:, None]
                h = hard[np.arange(n), position, natural][:, None]
                prior += np.where((j < bits)[:, None] & (label[..., j] != h), p, 0)
    total = surv["ped"] + prior
    out = {}
    for position in range(4):
        bits = entry["mods"][:, position] + 1
        r = entry["rdiag"][:, position][:, None]
        for axis in (0, 1):
            zf = fd.layer_index(position, axis, 4) >= 2 * meta["nss"] - meta["m"]
            a0 = surv["sym"][:, :, position, axis]
            term = surv["c"][:, :, position, axis]
            pairs = fd.axis_pairs(meta, position, axis, bits)
            for j in range(6):
                bit = labels[position, axis][..., j]
                l0 = np.where(surv["valid"] & (bit == 0), total, np.iinfo(np.int64).max).min(axis=1)
                l1 = np.where(surv["valid"] & (bit == 1), total, np.iinfo(np.int64).max).min(axis=1)
                flipped = fd.flip_level(term, r, a0, bits[:, None], j)
                delta = fd.level_cost(flipped, bits, pairs) - fd.level_cost(a0, bits, pairs)
                hyp = total + surv["pen"][:, :, position, axis, j] + delta
                hyp = np.where(surv["valid"] & zf[:, None], hyp, np.iinfo(np.int64).max)
                l0 = np.minimum(l0, np.where(bit == 1, hyp, np.iinfo(np.int64).max).min(axis=1))
                l1 = np.minimum(l1, np.where(bit == 0, hyp, np.iinfo(np.int64).max).min(axis=1))
                out[position, axis * 0 + axis, j] = (l0, l1)
    return out


@pytest.mark.parametrize(
    "name,k,m,llr_scale",
    [("nearsing_4096qam_4ss_40db", 4, 3, 1), ("iid_4096qam_4ss_m10db", 8, 4, 1), ("iid_64qam_4ss_20db", 8, 2, 16),
     ("rank1_256qam_4ss_30db", 16, 2, 2)],
)
def test_saturation_rule_keeps_the_sign_of_the_exact_totals(name, k, m, llr_scale):
    n = 400
    rng = np.random.default_rng(gen.seed_of(f"{name}/saturation"))
    stim, entry, meta = batch(name, n, k, m, llr_scale=llr_scale, priors=gen.random_priors(rng, n))
    if name.startswith("iid_4096qam_4ss_m10db"):
        stim.y_int[:] = np.where(rng.random(stim.y_int.shape) < 0.5, -(1 << 15), (1 << 15) - 1)
    result = run(meta, entry, stim)
    wide = wide_differences(meta, entry, result)
    clamped_any = 0
    nss_max = 4
    for position in range(nss_max - 4, nss_max):
        bits = entry["mods"][:, position] + 1
        for axis in (0, 1):
            for j in range(6):
                used = j < bits
                l0, l1 = wide[position, axis, j]
                fixed = np.minimum(PED_MAX, l0), np.minimum(PED_MAX, l1)
                exact = np.sign(l1 - l0)
                got = np.sign(fixed[1] - fixed[0])
                assert np.all(~used | (got == 0) | (got == exact))
                clamped_any += int(np.sum(used & ((l0 > PED_MAX) | (l1 > PED_MAX))))
    assert clamped_any > 0 or llr_scale == 16


def test_hard_decisions_follow_the_a_posteriori_llr():
    n = 1000
    rng = np.random.default_rng(gen.seed_of("hard_follows_d"))
    stim, entry, meta = batch("iid_64qam_4ss_16db", n, 2, 6)
    priors = gen.random_priors(rng, n, extreme=0.0) // 4
    result = run(meta, entry, stim, priors=priors, gain=np.full(n, 1 << 14))
    nonzero = result["llr"] != 0
    assert np.all((result["hard"] == (result["llr"] < 0))[nonzero])
    clear = run(meta, entry, stim)
    best_bits = clear["hard"]
    assert np.count_nonzero((result["hard"] != best_bits) & nonzero) > 0


# ----------------------------------------------------------------------------
# Exhaustive max-log search with priors
# ----------------------------------------------------------------------------
def leaf_table(entry, c_root, v, nss, ped_shift):
    """Every level vector of one vector with its fixed-point PED and natural bits per position."""
    per_position = []
    for p in range(4 - nss, 4):
        lv = cst.levels(int(entry["mods"][v, p]) + 1).tolist()
        per_position.append(list(itertools.product(lv, lv)))
    out = []
    for combo in itertools.product(*per_position):
        levels = dict(zip(range(4 - nss, 4), combo))
        c = {p: [int(c_root[v, p, 0]), int(c_root[v, p, 1])] for p in range(4)}
        ped = 0
        for p in range(3, 3 - nss, -1):
            r = int(entry["rdiag"][v, p])
            for axis in (0, 1):
                m_ = abs(c[p][axis] - r * levels[p][axis]) >> (ped_shift >> 1)
                m_ = min(m_, (1 << 16) - 1)
                ped = min(PED_MAX, ped + min(PED_MAX, (m_ * m_) >> (12 + (ped_shift & 1))))
            a_re, a_im = levels[p]
            for i in range(p):
                r_re, r_im = (int(x) for x in entry["roff"][v, p * (p - 1) // 2 + i])
                c[i] = [max(-(1 << 25), min((1 << 25) - 1, c[i][0] - r_re * a_re + r_im * a_im)),
                        max(-(1 << 25), min((1 << 25) - 1, c[i][1] - r_im * a_re - r_re * a_im))]
        bits = {p: cst.stream_bits(np.array(a[0]), np.array(a[1]), int(entry["mods"][v, p]) + 1).tolist()
                for p, a in levels.items()}
        out.append((ped, bits))
    return out


@pytest.mark.parametrize(
    "name,k,kind",
    [("iid_qpsk_1ss_3db", 4, "random"), ("iid_16qam_1ss_8db", 16, "random"), ("iid_16qam_1ss_8db", 16, "gaussian"),
     ("iid_qpsk_2ss_6db", 16, "random"), ("iid_qpsk_2ss_2db", 16, "gaussian")],
)
def test_full_coverage_equals_exhaustive_max_log_with_priors(name, k, kind):
    n = 60
    rng = np.random.default_rng(gen.seed_of(f"{name}/exhaustive_{kind}"))
    label_map = [1, 0, 3, 2, 5, 4, 7, 6, 9, 8, 11, 10]
    label_inv = [0, 1, 1, 0, 0, 1, 0, 0, 1, 0, 0, 1]
    stim, entry, meta = batch(name, n, k, 0, llr_scale=32, label_map=label_map, label_inv=label_inv)
    nss = stim.scenario.nss
    if kind == "random":
        priors = gen.random_priors(rng, n)
    else:
        natural = gen.quantize_priors(gen.gaussian_priors(rng, stim.bits, 0.7), 32)
        priors = gen.record_priors(natural, nss, stim.scenario.mod_bits, label_map, label_inv)
    gain = fd.prior_gain(stim.n0_int, 32)
    factor = int(meta["llr_factor"][0])
    c_root = fd.rotate(entry["qh"], stim.y_int)
    results = {ext: run(meta, entry, stim, priors=priors, gain=np.full(n, gain), ext=np.full(n, ext)) for ext in (0, 1)}
    checked = 0
    for v in range(n):
        table = leaf_table(entry, c_root, v, nss, int(meta["ped_shift"][v]))
        pairs = {}
        for p in range(4 - nss, 4):
            stream = int(entry["perm"][v, p])
            pairs[p] = plain_pairs(priors[v, stream], gain, label_map, label_inv, int(entry["mods"][v, p]) + 1)
        totals = []
        for ped, bits in table:
            prior = sum(pairs[p][i][0] for p in bits for i, b in enumerate(bits[p]) if b != pairs[p][i][1])
            totals.append(min(PED_MAX, ped + min(PED_MAX, prior)))
        lowest = min(totals)
        winners = [bits for t, (_, bits) in zip(totals, table) if t == lowest]
        for p in range(4 - nss, 4):
            stream = int(entry["perm"][v, p])
            for natural in range(len(pairs[p])):
                l0 = min(t for t, (_, bits) in zip(totals, table) if bits[p][natural] == 0)
                l1 = min(t for t, (_, bits) in zip(totals, table) if bits[p][natural] == 1)
                cost, h = pairs[p][natural]
                l0e = l0 - cost if h == 1 and l0 < PED_MAX else l0
                l1e = l1 - cost if h == 0 and l1 < PED_MAX else l1
                want = {0: plain_llr(l1 - l0, factor), 1: plain_llr(l1e - l0e, factor)}
                if l1 != l0:
                    want_hard = 0 if l1 > l0 else 1
                else:
                    assert {w[p][natural] for w in winners} == {0, 1}
                    want_hard = None
                for k_out in range(12):
                    if label_map[k_out] != natural:
                        continue
                    sign = -1 if label_inv[k_out] else 1
                    for ext in (0, 1):
                        assert results[ext]["llr"][v, stream, k_out] == sign * want[ext]
                        got = results[ext]["hard"][v, stream, k_out] ^ label_inv[k_out]
                        if want_hard is not None:
                            assert got == want_hard
                        else:
                            assert got in {w[p][natural] for w in winners}
                    checked += 1
    assert checked >= n * 2 * nss


# ----------------------------------------------------------------------------
# Floating-point references
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("name,k,nss,bits", [("iid_16qam_1ss_8db", 16, 1, 2), ("iid_qpsk_2ss_4db", 16, 2, 1)])
def test_float_full_coverage_equals_float_exhaustive(name, k, nss, bits):
    stim = gen.generate(name, 300)
    rng = np.random.default_rng(gen.seed_of(f"{name}/float_priors"))
    priors = gen.gaussian_priors(rng, stim.bits, 0.6, gen.used_bits(nss, bits))
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, nss, bits, k, 0, 1e9, priors=priors)
    app, ext, hard = fr.exhaustive_max_log(stim.h, stim.y, stim.n0, nss, bits, priors=priors, clip=1e9)
    assert np.allclose(det.llr, app, rtol=0, atol=1e-9)
    assert np.allclose(det.extrinsic, ext, rtol=0, atol=1e-9)
    assert np.array_equal(det.hard, hard)
    assert np.allclose(det.llr - det.extrinsic, priors, rtol=0, atol=1e-9)


def test_float_without_priors_is_unchanged():
    stim = gen.generate("iid_64qam_4ss_20db", 500)
    plain = fr.kbest_detect(stim.h, stim.y, stim.n0, 4, 3, 8, 2, 64.0)
    zero = fr.kbest_detect(stim.h, stim.y, stim.n0, 4, 3, 8, 2, 64.0, priors=np.zeros((500, 4, 12)))
    assert np.array_equal(plain.llr, zero.llr) and np.array_equal(plain.llr, plain.extrinsic)
    assert np.array_equal(plain.hard, zero.hard)
    best = fr.levels_to_bits(plain.levels, np.full((500, 4), 3))
    assert np.array_equal(plain.hard, best)


# ----------------------------------------------------------------------------
# Generator
# ----------------------------------------------------------------------------
def test_j_function_and_its_inverse():
    assert gen.j_function(0.0) == pytest.approx(0.0, abs=1e-12)
    for information in (0.25, 0.5, 0.75, 0.95):
        mu = gen.mean_of_information(information)
        assert gen.j_function(math.sqrt(2 * mu)) == pytest.approx(information, abs=1e-9)
    # Monte Carlo of 1 - E[log2(1 + exp(-L))] for a consistent Gaussian LLR
    rng = np.random.default_rng(gen.seed_of("j_function_check"))
    mu = gen.mean_of_information(0.5)
    llr = mu + math.sqrt(2 * mu) * rng.standard_normal(400000)
    assert 1 - np.mean(np.logaddexp(0, -llr)) / math.log(2) == pytest.approx(0.5, abs=3e-3)


def test_gaussian_priors_are_consistent():
    rng = np.random.default_rng(gen.seed_of("consistent_priors"))
    bits = rng.integers(0, 2, (200000, 1))
    llr = gen.gaussian_priors(rng, bits, 0.75)
    mu = gen.mean_of_information(0.75)
    sign = 1 - 2 * bits
    assert np.mean(llr * sign) == pytest.approx(mu, rel=0.01)
    assert np.var(llr * sign) == pytest.approx(2 * mu, rel=0.02)


def test_quantized_priors_and_record_layout():
    values = np.array([0.49, 0.5, -0.5, 1.5, -2.5, 400.0, -400.0, 63.7])
    assert gen.quantize_priors(values, 16).tolist() == [0, 1, -1, 2, -3, 127, -127, 64]
    assert gen.quantize_priors(values, 32).tolist() == [1, 1, -1, 3, -5, 127, -127, 127]
    assert gen.quantize_priors(np.array([100.0]), 16, llr_w=5).tolist() == [15]
    natural = np.arange(48).reshape(1, 4, 12)
    label_map = [2, 3, 0, 1, 12, 5, 4, 6, 7, 8, 9, 15]
    label_inv = [1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0]
    out = gen.record_priors(natural, 2, [2, 3], label_map, label_inv)
    assert out[0, 0].tolist() == [-2, 3, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0]
    assert out[0, 1].tolist() == [-14, 15, 12, 13, 0, 17, -16, 0, 0, 0, 0, 0]
    assert np.all(out[0, 2:] == 0)


def test_random_priors_cover_the_range():
    rng = np.random.default_rng(gen.seed_of("random_priors_range"))
    for llr_w in (5, 8):
        priors = gen.random_priors(rng, 50, llr_w)
        top = (1 << (llr_w - 1)) - 1
        assert priors.min() == -top - 1 and priors.max() == top
        assert np.any(priors == -top) and np.any(priors == 0)


# ----------------------------------------------------------------------------
# Datapath cover points
# ----------------------------------------------------------------------------
def best_total_bits(entry, result):
    """Natural bits by original stream of the candidate with the lowest total."""
    surv = result["survivors"]
    n = len(result["best"])
    out = np.zeros((n, 4, 12), dtype=np.int64)
    levels = surv["sym"][np.arange(n), result["best"]]
    for position in range(4):
        bits = entry["mods"][:, position] + 1
        for v in range(n):
            b = int(bits[v])
            natural = cst.stream_bits(np.array(levels[v, position, 0]), np.array(levels[v, position, 1]), b)
            out[v, int(entry["perm"][v, position]), : 2 * b] = natural
    return out


def test_datapath_cover_points_are_hit():
    n = 400
    hits = dict.fromkeys(("prior_max", "total_max", "band_max", "band_negative", "hard_not_best", "side_max"), 0)
    batches = [
        ("nearsing_4096qam_4ss_40db", 4, 3, 1),
        ("iid_64qam_4ss_16db", 2, 6, 16),
        ("nearsing_4096qam_4ss_40db", 4, 3, 4),
    ]
    for name, k, m, scale in batches:
        rng = np.random.default_rng(gen.seed_of(f"{name}/cover"))
        stim, entry, meta = batch(name, n, k, m, llr_scale=scale, priors=gen.random_priors(rng, n))
        result = run(meta, entry, stim)
        surv = result["survivors"]
        valid = surv["valid"]
        hits["prior_max"] += int(np.sum(valid & (surv["prior"] == PED_MAX)))
        hits["total_max"] += int(np.sum(valid & (fd.totals(surv) == PED_MAX)))
        band = np.where(valid[..., None, None, None], surv["band"], 0)
        hits["band_max"] += int(np.sum(band == PED_MAX))
        hits["band_negative"] += int(np.sum(band < 0))
        differ = (result["hard"] != best_total_bits(entry, result)) & (result["llr"] != 0)
        hits["hard_not_best"] += int(np.sum(differ[:, :, :6]))
        for (l0, l1) in wide_differences(meta, entry, result).values():
            low, high = np.minimum(l0, l1), np.maximum(l0, l1)
            hits["side_max"] += int(np.sum((low < PED_MAX) & (high >= PED_MAX) & (high < np.iinfo(np.int64).max)))
    assert all(count > 0 for count in hits.values()), str(hits)


def test_decoder_priors_of_the_closed_loop():
    stim, priors = gen.decoder_priors(4, 15.5)
    assert priors.shape == (4 * 27, 4, 12) and len(stim.y_int) == 4 * 27
    assert priors.min() >= -127 and priors.max() <= 127
    assert np.all(priors[:, :, 6:] == 0)
    strong = np.abs(priors[:, :, :6]) > 4
    sent = stim.bits[:, :, :6]
    assert np.mean((priors[:, :, :6] < 0)[strong] == (sent == 1)[strong]) > 0.9


def test_band_takes_the_ceiling_where_the_flipped_increment_saturates():
    # QPSK, PED_SHIFT 0: c = 40000 and r = 10000 slice to a0 = 1 with inc 219726.
    # The flipped level -1 has e = 50000 and a saturated increment, so pen =
    # PED_MAX - 219726 = 42417. A prior of P = 5000 on bit value 1 gives delta =
    # -5000, and the band is PED_MAX, not 37417. With r = 1000 and c = 1500 the
    # flipped increment (2500^2 >> 12 = 1525) is exact and the band is pen + delta.
    pairs = (np.array([[5000, 0, 0, 0, 0, 0]]), np.array([[0, 0, 0, 0, 0, 0]]))
    c = np.array([[40000, 1500]])
    r = np.array([[10000, 1000]])
    bits = np.array([[1]])
    a0, _ = fd.exact_slice(c, r, bits)
    pen = fd.zf_penalties(c, r, bits, a0, np.array([[0]]))
    band = fd.zf_bands(c, r, bits, a0, np.array([[0]]), pen, pairs)
    assert a0.tolist() == [[1, 1]]
    assert pen[..., 0].tolist() == [[PED_MAX - 219726, 1525 - 61]]
    assert band[..., 0].tolist() == [[PED_MAX, 1525 - 61 - 5000]]
