# ----------------------------------------------------------------------------
# test_fixed.py: checks of the fixed-point detection model
# ----------------------------------------------------------------------------
import itertools
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import constellation as cst  # noqa: E402
from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import fixed_qrd as fq  # noqa: E402
from dmd_model import gen  # noqa: E402

PED_MAX = (1 << 18) - 1


# ----------------------------------------------------------------------------
# Independent helpers
# ----------------------------------------------------------------------------
def plain_increment(c, r, a, ped_shift):
    e = c - r * a
    m = abs(e) >> (ped_shift >> 1)
    return min(PED_MAX, (m * m) >> (12 + (ped_shift & 1)))


def sat26(value):
    return max(-(1 << 25), min((1 << 25) - 1, value))


def path_peds(c_root, entry, v, nss, levels, ped_shift):
    """PED after every real layer of one level vector (position order levels)."""
    nss_max = entry["rdiag"].shape[1]
    c = [[int(c_root[v, p, 0]), int(c_root[v, p, 1])] for p in range(nss_max)]
    ped = 0
    out = []
    for p in range(nss_max - 1, nss_max - nss - 1, -1):
        r = int(entry["rdiag"][v, p])
        for axis in (0, 1):
            ped = min(PED_MAX, ped + plain_increment(c[p][axis], r, int(levels[p][axis]), ped_shift))
            out.append(ped)
        a_re, a_im = int(levels[p][0]), int(levels[p][1])
        for i in range(p):
            r_re, r_im = (int(x) for x in entry["roff"][v, p * (p - 1) // 2 + i])
            c[i] = [sat26(c[i][0] - r_re * a_re + r_im * a_im), sat26(c[i][1] - r_im * a_re - r_re * a_im)]
    return out


def literal_children(c, r, b, count):
    top = (1 << b) - 1
    k = c // (2 * r) - 3
    while not (2 * k * r <= c < 2 * (k + 1) * r):
        k += 1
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


def fixed_batch(name, n, k, m, snr_db=None, clip=127):
    stim = gen.generate(name, n, snr_db=snr_db)
    scn = stim.scenario
    sigma, _, _ = fd.noise_terms(stim.n0_int)
    entry = fq.qr_entry(stim.h_int, scn.nss, [scn.mod_bits - 1] * 4, sigma)
    meta = fd.uniform_meta(n, scn.nss, k, m, stim.n0_int, clip=clip)
    return stim, entry, meta


def exhaustive(entry, c_root, nss, ped_shift, v):
    """Every level vector of one vector with its fixed-point PED path."""
    nss_max = entry["rdiag"].shape[1]
    axes = []
    for p in range(nss_max - nss, nss_max):
        lv = cst.levels(int(entry["mods"][v, p]) + 1).tolist()
        axes.append(list(itertools.product(lv, lv)))
    out = []
    for combo in itertools.product(*axes):
        levels = [(0, 0)] * (nss_max - nss) + list(combo)
        out.append((path_peds(c_root, entry, v, nss, levels, ped_shift), levels))
    return out


def position_bits(entry, v, levels):
    """Natural-order bits per position of a level vector."""
    bits = {}
    for p, (a_re, a_im) in enumerate(levels):
        b = int(entry["mods"][v, p]) + 1
        bits[p] = cst.stream_bits(np.array(a_re), np.array(a_im), b).tolist()
    return bits


# ----------------------------------------------------------------------------
# Noise terms and labels
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "n0,sigma,shift,inv",
    [
        (16, 64, 0, 65536),
        (17, 65, 0, 61680),
        (31, 89, 0, 33825),
        (256, 256, 4, 65536),
        (1000, 505, 5, 33554),
        (0xFFFFFFFF, 1048575, 27, 32768),
    ],
)
def test_noise_terms(n0, sigma, shift, inv):
    assert fd.noise_terms(n0) == (sigma, shift, inv)


def test_noise_floor_refused():
    with pytest.raises(ValueError):
        fd.noise_terms(15)


def test_gray_labels():
    assert cst.gray_label(np.array([-3, -1, 1, 3]), 2).tolist() == [0, 1, 3, 2]
    assert cst.gray_label(np.array([-7, -5, -3, -1, 1, 3, 5, 7]), 3).tolist() == [0, 1, 3, 2, 6, 7, 5, 4]


def test_step_table():
    assert fq.step_values() == list(fq.STEP)


@pytest.mark.parametrize("b", range(1, 7))
def test_flip_neighbours_match_search(b):
    lv = cst.levels(b)
    labels = cst.gray_label(lv, b)
    for a0 in lv:
        i0 = (a0 + (1 << b) - 1) >> 1
        for j in range(b):
            q = b - 1 - j
            left, left_ok, right, right_ok = fd.flip_neighbours(np.array(a0), np.array(b), j)
            flipped = [a for a, lab in zip(lv, labels) if ((lab >> q) & 1) != ((labels[i0] >> q) & 1)]
            below = [a for a in flipped if a < a0]
            above = [a for a in flipped if a > a0]
            assert bool(left_ok) == bool(below) and bool(right_ok) == bool(above)
            if below:
                assert int(left) == max(below)
            if above:
                assert int(right) == min(above)


# ----------------------------------------------------------------------------
# Enumeration
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("b", range(1, 7))
def test_children_order(b):
    rng = np.random.default_rng(b)
    r = rng.integers(1, 5000, 300)
    c = rng.integers(-(1 << 25), 1 << 25, 300) // rng.integers(1, 5000, 300)
    count = 16
    levels, valid = fd.children(c, r, np.full(300, b), count)
    for v in range(300):
        expected = literal_children(int(c[v]), int(r[v]), b, count)
        assert levels[v][valid[v]].tolist() == expected


def test_zf_penalties_match_search():
    rng = np.random.default_rng(5)
    for b in range(1, 7):
        r = rng.integers(1, 3000, 200)
        c = rng.integers(-(1 << 22), 1 << 22, 200)
        shift = rng.integers(0, 28, 200)
        a0, _ = fd.exact_slice(c, r, np.full(200, b))
        pen = fd.zf_penalties(c, r, np.full(200, b), a0, shift)
        lv = cst.levels(b)
        for v in range(200):
            inc = [plain_increment(int(c[v]), int(r[v]), int(a), int(shift[v])) for a in lv]
            label0 = int(cst.gray_label(a0[v], b))
            inc0 = plain_increment(int(c[v]), int(r[v]), int(a0[v]), int(shift[v]))
            assert inc0 == min(inc)
            for j in range(6):
                if j >= b:
                    assert pen[v, j] == 0
                    continue
                q = b - 1 - j
                best = min(x for x, a in zip(inc, lv) if ((int(cst.gray_label(a, b)) >> q) & 1) != ((label0 >> q) & 1))
                assert pen[v, j] == best - inc0


# ----------------------------------------------------------------------------
# K-best invariants
# ----------------------------------------------------------------------------
INVARIANT_CASES = [
    ("iid_16qam_4ss", 6, 3),
    ("iid_64qam_2ss", 8, 0),
    ("iid_qpsk_3ss", 5, 2),
    ("corr0p9_256qam_4ss", 16, 2),
    ("rank1_16qam_2ss", 4, 1),
]


@pytest.mark.parametrize("name,k,m", INVARIANT_CASES)
def test_kbest_layers_keep_k_smallest(name, k, m):
    n = 60
    stim, entry, meta = fixed_batch(name, n, k, m)
    nss = stim.scenario.nss
    nss_max = entry["rdiag"].shape[1]
    surv = fd.root(fd.rotate(entry["qh"], stim.y_int), k)
    checked = 0
    for index in range(1, nss + 1):
        p = nss_max - index
        r = entry["rdiag"][:, p]
        bits = entry["mods"][:, p] + 1
        staged, _ = fd.stage(meta, entry, surv, index)
        for axis in (0, 1):
            if fd.layer_index(p, axis, nss_max) >= 2 * nss - m:
                surv = fd.zf_layer(surv, p, axis, r, bits, meta["ped_shift"])
                continue
            after = fd.kbest_layer(surv, p, axis, r, bits, meta["k"], meta["ped_shift"])
            for v in range(n):
                cands = []
                for parent in range(k):
                    if not surv["valid"][v, parent]:
                        continue
                    c = int(surv["c"][v, parent, p, axis])
                    for rank, a in enumerate(literal_children(c, int(r[v]), int(bits[v]), k)):
                        inc = plain_increment(c, int(r[v]), a, int(meta["ped_shift"][v]))
                        cands.append((min(PED_MAX, int(surv["ped"][v, parent]) + inc), parent, rank, a))
                expected = sorted(cands)[:k]
                kept = [(int(after["ped"][v, i]), int(after["sym"][v, i, p, axis])) for i in range(k) if after["valid"][v, i]]
                assert kept == [(e[0], e[3]) for e in expected]
                checked += 1
            surv = after
        surv = fd.update(surv, entry, p)
        for name_ in ("valid", "ped", "sym", "c"):
            assert np.array_equal(surv[name_], staged[name_])
    assert checked == n * (2 * nss - m)


def _run_to(meta, entry, y, width, stages):
    surv = fd.root(fd.rotate(entry["qh"], y), width)
    for index in range(1, stages + 1):
        surv, _ = fd.stage(meta, entry, surv, index)
    return surv


@pytest.mark.parametrize("name,k,m", INVARIANT_CASES)
def test_peds_never_decrease(name, k, m):
    n = 80
    stim, entry, meta = fixed_batch(name, n, k, m)
    nss = stim.scenario.nss
    res = fd.detect(meta, entry, entry["qh"], stim.y_int)
    surv = res["survivors"]
    c_root = fd.rotate(entry["qh"], stim.y_int)
    for v in range(n):
        for i in range(k):
            if not surv["valid"][v, i]:
                continue
            levels = [tuple(surv["sym"][v, i, p]) for p in range(entry["rdiag"].shape[1])]
            path = path_peds(c_root, entry, v, nss, levels, int(meta["ped_shift"][v]))
            assert all(b >= a for a, b in zip(path, path[1:]))
            assert path[-1] == surv["ped"][v, i]


def test_two_slot_fold_equals_one_list():
    # two halves of eight parents selected apart, then folded by (key, slot, rank)
    n = 40
    stim, entry, meta = fixed_batch("iid_256qam_4ss_26db", n, 16, 0)
    surv = _run_to(meta, entry, stim.y_int, 16, 1)
    p, axis = 2, 0
    r = entry["rdiag"][:, p]
    bits = entry["mods"][:, p] + 1
    whole = fd.kbest_layer(surv, p, axis, r, bits, meta["k"], meta["ped_shift"])
    for v in range(n):
        halves = []
        for slot in (0, 1):
            cands = []
            for parent in range(8 * slot, 8 * slot + 8):
                if not surv["valid"][v, parent]:
                    continue
                c = int(surv["c"][v, parent, p, axis])
                for rank, a in enumerate(literal_children(c, int(r[v]), int(bits[v]), 16)):
                    ped = min(PED_MAX, int(surv["ped"][v, parent]) + plain_increment(c, int(r[v]), a, int(meta["ped_shift"][v])))
                    cands.append((ped, parent, rank, a))
            halves.append(sorted(cands)[:16])
        folded = sorted(halves[0] + halves[1])[:16]
        kept = [(int(whole["ped"][v, i]), int(whole["sym"][v, i, p, axis])) for i in range(16) if whole["valid"][v, i]]
        assert kept == [(e[0], e[3]) for e in folded]


# ----------------------------------------------------------------------------
# Full coverage
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "name,k",
    [("iid_qpsk_1ss_3db", 2), ("iid_16qam_1ss_8db", 4), ("iid_64qam_1ss_14db", 8), ("iid_256qam_1ss_20db", 16)],
)
def test_full_coverage_1ss_equals_exhaustive(name, k):
    n = 40
    stim, entry, meta = fixed_batch(name, n, k, 0)
    res = fd.detect(meta, entry, entry["qh"], stim.y_int)
    c_root = fd.rotate(entry["qh"], stim.y_int)
    b = stim.scenario.mod_bits
    lv = cst.levels(b)
    shift = meta["ped_shift"][:, None]
    r = entry["rdiag"][:, 3][:, None]

    def axis_inc(c):
        m = np.abs(c[:, None] - r * lv[None, :]) >> (shift >> 1)
        return np.minimum(PED_MAX, (m * m) >> (12 + (shift & 1)))

    inc_re = axis_inc(c_root[:, 3, 0])
    inc_im = axis_inc(c_root[:, 3, 1])
    total = np.minimum(PED_MAX, np.minimum(PED_MAX, inc_re)[:, :, None] + inc_im[:, None, :]).reshape(n, -1)
    best = total.min(axis=1)
    assert np.array_equal(res["survivors"]["ped"][np.arange(n), res["best"]], best)
    for v in range(n):
        winners = np.nonzero(total[v] == best[v])[0]
        if len(winners) == 1:
            a_re, a_im = lv[winners[0] // len(lv)], lv[winners[0] % len(lv)]
            bits = cst.stream_bits(np.array(a_re), np.array(a_im), b).tolist()
            assert res["hard"][v, 0, : 2 * b].tolist() == bits


def test_full_coverage_2ss_qpsk_k16_llrs_equal_exhaustive():
    n = 60
    stim, entry, meta = fixed_batch("iid_qpsk_2ss_6db", n, 16, 0)
    res = fd.detect(meta, entry, entry["qh"], stim.y_int)
    c_root = fd.rotate(entry["qh"], stim.y_int)
    factor = int(meta["llr_factor"][0])
    for v in range(n):
        table = exhaustive(entry, c_root, 2, int(meta["ped_shift"][v]), v)
        peds = sorted(t[0][-1] for t in table)
        kept = sorted(int(x) for x in res["survivors"]["ped"][v][res["survivors"]["valid"][v]])
        assert kept == peds
        for p in (2, 3):
            stream = int(entry["perm"][v, p])
            for bit in range(2):
                l0 = min(t[0][-1] for t in table if position_bits(entry, v, t[1])[p][bit] == 0)
                l1 = min(t[0][-1] for t in table if position_bits(entry, v, t[1])[p][bit] == 1)
                d = l1 - l0
                mag = min((abs(d) * factor + (1 << 23)) >> 24, 127)
                assert res["llr"][v, stream, bit] == (mag if d > 0 else -mag)


# ----------------------------------------------------------------------------
# Hand-checked zero-forcing case
# ----------------------------------------------------------------------------
def hand_lattice(rdiag, mods, perm):
    n = 1
    return {
        "perm": np.array([perm]),
        "mods": np.array([mods]),
        "rdiag": np.array([rdiag]),
        "roff": np.zeros((n, 6, 2), dtype=np.int64),
    }


def test_o1_one_stream_qpsk_k2_m1():
    # r~ = 10 y LSB, c = (3, 1) y LSB, N0 = 16: Re increments 49 and 169,
    # Im best 81 and flipped 121, so the Im penalty is 40 and L0 - L1 = 40.
    lattice = hand_lattice([64, 64, 64, 640], [0, 0, 0, 0], [1, 2, 3, 0])
    meta = fd.uniform_meta(1, 1, 2, 1, 16)
    c = np.zeros((1, 4, 2), dtype=np.int64)
    c[0, 3] = [192, 64]
    surv = fd.root(c, 2)
    for index in range(1, 5):
        surv, pen = fd.stage(meta, lattice, surv, index)
        if index == 1:
            assert pen[0, 0, 1, 0] == 40
            assert pen[0, 0, 0, 0] == 0
    assert surv["valid"][0].tolist() == [True, True]
    assert surv["ped"][0].tolist() == [130, 250]
    assert surv["sym"][0, :, 3].tolist() == [[1, 1], [-1, 1]]
    out = fd.llr(meta, lattice, surv, 8)
    # Re: (250 - 130) / 16 = 7.5 rounds to 8; Im: 40 / 16 = 2.5 rounds to 3
    assert out["llr"][0, 0, :4].tolist() == [-8, -3, 0, 0]
    assert out["hard"][0, 0, :4].tolist() == [1, 1, 0, 0]
    assert out["sat_count"][0] == 0 and out["clip_count"][0] == 0


def test_clip_and_saturation_counts():
    # K=1 with no zero-forcing leaves one hypothesis per bit, so every bit clips
    lattice = hand_lattice([64, 64, 64, 640], [0, 0, 0, 1], [1, 2, 3, 0])
    meta = fd.uniform_meta(1, 1, 1, 0, 16, clip=100)
    c = np.zeros((1, 4, 2), dtype=np.int64)
    c[0, 3] = [192 * 3, -64 * 5]
    surv = fd.root(c, 1)
    for index in range(1, 5):
        surv, _ = fd.stage(meta, lattice, surv, index)
    out = fd.llr(meta, lattice, surv, 6)
    # 16-QAM: a = (1, -1) has labels 0b11 and 0b01, limited to 31 at LLR_W 6
    assert out["llr"][0, 0, :4].tolist() == [-31, -31, 31, -31]
    assert out["clip_count"][0] == 4 and out["sat_count"][0] == 0


def test_label_map_and_inversion():
    lattice = hand_lattice([64, 64, 640, 640], [0, 0, 1, 0], [2, 3, 1, 0])
    label_map = [3, 2, 1, 0, 4, 5, 6, 7, 8, 9, 10, 11]
    label_inv = [1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0]
    meta = fd.uniform_meta(1, 2, 1, 0, 16, label_map=label_map, label_inv=label_inv)
    c = np.zeros((1, 4, 2), dtype=np.int64)
    c[0, 3] = [192, -192]
    c[0, 2] = [192 * 3, -64 * 5]
    surv = fd.root(c, 1)
    for index in range(1, 5):
        surv, _ = fd.stage(meta, lattice, surv, index)
    out = fd.llr(meta, lattice, surv, 8)
    # position 3 (stream 0, QPSK) decides (1, -1), natural bits 1 0
    assert out["hard"][0, 0, :6].tolist() == [0, 0, 0, 1, 0, 0]
    assert out["llr"][0, 0, :6].tolist() == [0, 0, 127, -127, 0, 0]
    # position 2 (stream 1, 16-QAM) decides (1, -1), natural bits 1 1 0 1
    assert out["hard"][0, 1, :6].tolist() == [0, 0, 1, 1, 0, 0]
    assert out["llr"][0, 1, :6].tolist() == [127, 127, -127, -127, 0, 0]
    assert np.all(out["llr"][0, 2:] == 0) and np.all(out["hard"][0, 2:] == 0)


# ----------------------------------------------------------------------------
# Rotation and packing
# ----------------------------------------------------------------------------
def test_rotation_rounding():
    qh = np.zeros((1, 4, 4, 2), dtype=np.int64)
    y = np.zeros((1, 4, 2), dtype=np.int64)
    qh[0, 0, 0] = [1 << 16, 0]
    qh[0, 1, 1] = [0, 1 << 15]
    qh[0, 2, 2] = [(1 << 17) - 1, -(1 << 17)]
    y[0, 0] = [3, -5]
    y[0, 1] = [7, 9]
    y[0, 2] = [-(1 << 15), (1 << 15) - 1]
    c = fd.rotate(qh, y)
    assert c[0, 0].tolist() == [3 * 64, -5 * 64]
    # j 0.5 (7 + 9j) = -4.5 + 3.5j
    assert c[0, 1].tolist() == [-288, 224]
    # Re is (2^15 - 2^17) / 2^10 = -96 exactly, Im just below 2^23
    assert c[0, 2].tolist() == [-96, 8388448]
    assert c[0, 3].tolist() == [0, 0]


def test_pack_entry_layout():
    nss_max = 4
    entry = {
        "perm": np.array([[1, 2, 3, 0]]),
        "mods": np.array([[0, 0, 5, 3]]),
        "rdiag": np.array([[1, 2, (1 << 23) - 1, 4]]),
        "roff": np.zeros((1, 6, 2), dtype=np.int64),
        "qh": np.zeros((1, 4, 4, 2), dtype=np.int64),
    }
    entry["roff"][0, 5] = [-1, 5]
    entry["qh"][0, 0, 0] = [-2, 7]
    word = fq.pack_entry(entry)
    width = fq.entry_width(nss_max)
    assert width == 11 + 4 * (2 + 3 + 23) + 6 * 48 + 16 * 36
    assert word >> (width - 11) == 0  # tone mode
    assert word >> (width - 13) == 0  # perm[3]
    assert (word >> (width - 19)) & 0xFF == 0b00111001  # perm[3..0] = 0, 3, 2, 1
    moded = dict(entry, bin=np.array([2]), k=np.array([12]), m=np.array([3]))
    assert fq.pack_entry(moded) >> (width - 11) == (2 << 9) | (12 << 4) | 3
    assert word & ((1 << 18) - 1) == (1 << 18) - 2
    assert (word >> 18) & ((1 << 18) - 1) == 7
    qh_bits = 16 * 36
    assert (word >> (qh_bits + 5 * 48)) & ((1 << 24) - 1) == (1 << 24) - 1
    assert (word >> (qh_bits + 5 * 48 + 24)) & ((1 << 24) - 1) == 5
    rdiag_lsb = qh_bits + 6 * 48
    assert (word >> rdiag_lsb) & ((1 << 23) - 1) == 1
    assert (word >> (rdiag_lsb + 2 * 23)) & ((1 << 23) - 1) == (1 << 23) - 1
    mods_lsb = rdiag_lsb + 4 * 23
    assert (word >> mods_lsb) & 0xFFF == (3 << 9) | (5 << 6)


# ----------------------------------------------------------------------------
# QR unit against a scalar transcription of the reference procedure
# ----------------------------------------------------------------------------
KINV = 10188014


def scalar_qrd(h, sigma, nss, mods, n, nrx=4, rows=4):
    """One tone, ``h[j][r] = (re, im)`` for ``rows`` antennas, plain Python integers."""

    def comp(t):
        return (t * KINV + (1 << 23)) >> 24

    def cordic(x, y, dirs=None):
        out = []
        for i in range(16):
            d = (1 if y < 0 else -1) if dirs is None else dirs[i]
            x, y = x - d * (y >> i), y + d * (x >> i)
            out.append(d)
        return x, y, out

    active = [j < nss for j in range(n)]
    h = [[h[j][r] if active[j] and r < nrx else (0, 0) for r in range(rows)] for j in range(n)]
    norm = [sum(a * a + b * b for a, b in h[j]) for j in range(n)]
    perm = [0] * n
    for j in range(n):
        if active[j]:
            rank = sum(1 for k in range(nss) if norm[k] < norm[j] or (norm[k] == norm[j] and k < j))
            perm[n - nss + rank] = j
        else:
            perm[j - nss] = j
    mod = [mods[perm[p]] if p >= n - nss else 0 for p in range(n)]
    rr = [[[sigma << 6 if k == p else 0, 0] for k in range(n)] for p in range(n)]
    zz = [[[0, 0] for _ in range(rows)] for _ in range(n)]
    for row in range(nrx):
        u = [[h[perm[k]][row][0] << 10, h[perm[k]][row][1] << 10] for k in range(n)]
        v = [[1 << 18 if c == row else 0, 0] for c in range(rows)]
        for p in range(n):
            if not (u[p][1] == 0 and u[p][0] >= 0):
                if u[p][0] < 0:
                    u = [[-a, -b] for a, b in u]
                    v = [[-a, -b] for a, b in v]
                x, _, dirs = cordic(u[p][0], u[p][1])
                for w in u[p + 1:] + v:
                    a, b, _ = cordic(w[0], w[1], dirs)
                    w[0], w[1] = comp(a), comp(b)
                u[p] = [comp(x), 0]
            if u[p][0] != 0:
                x, _, dirs = cordic(rr[p][p][0], u[p][0])
                pairs = [(rr[p][k], u[k]) for k in range(p + 1, n)] + [(zz[p][c], v[c]) for c in range(rows)]
                for state, incoming in pairs:
                    for part in (0, 1):
                        a, b, _ = cordic(state[part], incoming[part], dirs)
                        state[part], incoming[part] = comp(a), comp(b)
                rr[p][p][0] = comp(x)
            u[p] = [0, 0]
    step = [fq.STEP[mod[j]] if j >= n - nss else 65536 for j in range(n)]
    rdiag = [min((1 << 23) - 1, max(0, (rr[p][p][0] * step[p] + (1 << 19)) >> 20)) for p in range(n)]
    roff = []
    for j in range(1, n):
        for i in range(j):
            roff.append([max(-(1 << 23), min((1 << 23) - 1, (rr[i][j][part] * step[j] + (1 << 19)) >> 20)) for part in (0, 1)])
    qh = [[[max(-(1 << 17), min((1 << 17) - 1, (zz[p][c][part] + 2) >> 2)) for part in (0, 1)] for c in range(rows)] for p in range(n)]
    return perm, mod, rdiag, roff, qh


@pytest.mark.parametrize("name", ["iid_16qam_4ss", "rank1_qpsk_3ss", "nearsing_256qam_2ss", "iid_4096qam_1ss"])
def test_qrd_matches_scalar_procedure(name):
    n = 25
    stim = gen.generate(name, n)
    scn = stim.scenario
    mods = [scn.mod_bits - 1, 5, 0, 3]
    sigma = fd.noise_terms(max(16, stim.n0_int))[0]
    h = stim.h_int.copy()
    h[0] = 0
    h[1, :, :, :] = h[1, :, :1, :]
    h[2] = np.where(h[2] > 0, (1 << 15) - 1, -(1 << 15))
    entry = fq.qr_entry(h, scn.nss, mods[: 4], sigma)
    for v in range(n):
        tone = [[tuple(int(x) for x in h[v, r, j]) for r in range(4)] for j in range(4)]
        perm, mod, rdiag, roff, qh = scalar_qrd(tone, sigma, scn.nss, mods, 4)
        assert entry["perm"][v].tolist() == perm
        assert entry["mods"][v].tolist() == mod
        assert entry["rdiag"][v].tolist() == rdiag
        assert entry["roff"][v].tolist() == roff
        assert entry["qh"][v].tolist() == qh


def test_qrd_close_to_float_qr():
    n = 200
    stim = gen.generate("iid_64qam_4ss_20db", n)
    sigma = fd.noise_terms(stim.n0_int)[0]
    entry = fq.qr_entry(stim.h_int, 4, [2] * 4, sigma)
    hz = stim.h_int[..., 0] + 1j * stim.h_int[..., 1]
    hp = np.take_along_axis(hz, entry["perm"][:, None, :], axis=2)
    ext = np.concatenate([hp, (sigma / 16.0) * np.broadcast_to(np.eye(4), (n, 4, 4))], axis=1)
    q, r = np.linalg.qr(ext)
    phase = np.diagonal(r, axis1=1, axis2=2) / np.abs(np.diagonal(r, axis1=1, axis2=2))
    r = np.conj(phase)[:, :, None] * r
    q = q * phase[:, None, :]
    scale = fq.STEP[2] / 65536.0 * 64.0
    expected = np.abs(np.diagonal(r, axis1=1, axis2=2)) * scale
    assert np.all(np.abs(entry["rdiag"] - expected) < 2 + 2e-4 * expected)
    q1h = np.conj(np.swapaxes(q[:, :4, :], 1, 2)) * 65536.0
    assert np.max(np.abs(entry["qh"][..., 0] - q1h.real)) < 40
    assert np.max(np.abs(entry["qh"][..., 1] - q1h.imag)) < 40
