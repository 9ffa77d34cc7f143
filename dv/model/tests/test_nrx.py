# ----------------------------------------------------------------------------
# test_nrx.py: receive antenna count through the model
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import fixed_qrd as fq  # noqa: E402
from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402
from dmd_model import top  # noqa: E402
from test_fixed import exhaustive, position_bits, scalar_qrd  # noqa: E402

NRX_MAX = 8


def garbage_channel(rng, n, nss_max=4, rows=NRX_MAX):
    """s16 channels with every lane and column drawn, ignored ones included."""
    return rng.integers(-(1 << 15), 1 << 15, size=(n, rows, nss_max, 2))


def entry_of(h, nss, mods, n0, nrx):
    sigma = fd.noise_terms(n0)[0]
    return fq.qr_entry(h, nss, mods, sigma, nrx=nrx)


# ----------------------------------------------------------------------------
# Generator
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("rank", [1, 2])
def test_rank_deficient_8x4(rank):
    stim = gen.generate(f"rank{rank}_64qam_4ss_8rx", 50)
    assert stim.h.shape == (50, 8, 4) and stim.h_int.shape == (50, 8, 4, 2) and stim.y_int.shape == (50, 8, 2)
    sv = np.linalg.svd(stim.h, compute_uv=False)
    assert np.all(sv[:, rank - 1] > 1e-3) and np.all(sv[:, rank:] < 1e-9 * sv[:, :1])


def test_eight_antenna_names_keep_four_antenna_stimulus():
    old = gen.generate("corr0p5_16qam_3ss_20db", 20)
    new = gen.generate("corr0p5_16qam_3ss_20db", 20, seed=old.seed)
    assert old.scenario.nrx == 4 and np.array_equal(old.h_int, new.h_int)
    wide = gen.generate("corr0p5_16qam_3ss_8rx_20db", 20)
    assert wide.h.shape == (20, 8, 4) and wide.scenario.nrx == 8
    with pytest.raises(ValueError):
        gen.parse("iid_qpsk_1ss_9rx")


@pytest.mark.parametrize("fill", ["zero", "random"])
def test_beats_carry_nrx_max_lanes(fill):
    rng = np.random.default_rng(5)
    h = garbage_channel(rng, 3, rows=3)
    beats = gen.channel_beats(h, NRX_MAX, fill, rng)
    y = gen.vector_beats(h[:, :, 0], NRX_MAX, fill, rng)
    for tone in range(3):
        assert np.array_equal(top.samples_of(y[tone])[:3], h[tone, :, 0])
        for column in range(4):
            lanes = top.samples_of(beats[tone][column])
            assert np.array_equal(lanes[:3], h[tone, :, column])
            assert np.any(lanes[3:] != 0) == (fill == "random")
    assert max(b.bit_length() for b in y) <= 32 * NRX_MAX


# ----------------------------------------------------------------------------
# QR unit at NRX
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("nrx", range(1, NRX_MAX + 1))
def test_qh_columns_at_or_above_nrx_are_zero(nrx):
    rng = np.random.default_rng(nrx)
    nss = min(nrx, 4)
    entry = entry_of(garbage_channel(rng, 200), nss, [0, 3, 5, 2], 300, nrx)
    assert entry["qh"].shape == (200, 4, NRX_MAX, 2)
    assert not np.any(entry["qh"][:, :, nrx:])
    # a full-rank tone has no zero column below NRX
    assert np.all(np.any(entry["qh"][:, :, :nrx] != 0, axis=(1, 3)))


@pytest.mark.parametrize("nrx,nss", [(1, 1), (2, 2), (3, 1), (4, 4), (5, 3), (6, 4), (7, 2), (8, 4)])
def test_qrd_of_nrx_rows_equals_the_wide_one(nrx, nss):
    rng = np.random.default_rng(100 + nrx)
    wide = garbage_channel(rng, 100)
    mods = [1, 2, 3, 5]
    narrow = entry_of(wide[:, :nrx], nss, mods, 1000, None)
    full = entry_of(wide, nss, mods, 1000, nrx)
    for name in ("perm", "mods", "rdiag", "roff"):
        assert np.array_equal(narrow[name], full[name]), name
    assert np.array_equal(full["qh"][:, :, :nrx], narrow["qh"])
    assert not np.any(full["qh"][:, :, nrx:])

    # the same rows zeroed in a wide tone give the same entry
    zeroed = wide.copy()
    zeroed[:, nrx:] = 0
    same = entry_of(zeroed, nss, mods, 1000, NRX_MAX)
    for name in full:
        assert np.array_equal(same[name], full[name]), name


@pytest.mark.parametrize("nrx", [1, 3, 5, 8])
def test_qrd_matches_scalar_procedure_at_eight_lanes(nrx):
    n = 12
    rng = np.random.default_rng(200 + nrx)
    h = garbage_channel(rng, n)
    h[0] = np.where(h[0] > 0, (1 << 15) - 1, -(1 << 15))
    h[1] = -(1 << 15)
    nss = min(nrx, 4)
    mods = [2, 5, 0, 3]
    sigma = fd.noise_terms(4000)[0]
    entry = fq.qr_entry(h, nss, mods, sigma, nrx=nrx)
    for v in range(n):
        tone = [[tuple(int(x) for x in h[v, r, j]) for r in range(NRX_MAX)] for j in range(4)]
        perm, mod, rdiag, roff, qh = scalar_qrd(tone, sigma, nss, mods, 4, nrx=nrx, rows=NRX_MAX)
        assert entry["perm"][v].tolist() == perm
        assert entry["mods"][v].tolist() == mod
        assert entry["rdiag"][v].tolist() == rdiag
        assert entry["roff"][v].tolist() == roff
        assert entry["qh"][v].tolist() == qh


def test_qrd_close_to_float_qr_at_eight_antennas():
    n = 200
    stim = gen.generate("iid_64qam_4ss_8rx_12db", n)
    entry = entry_of(stim.h_int, 4, [2] * 4, stim.n0_int, 8)
    qr = fr.sorted_mmse_qr(gen.dequantize(stim.h_int), stim.n0_int / float(1 << 24), 4, 3)
    assert np.array_equal(entry["perm"], qr.perm)
    q1h = qr.q1h * 65536.0
    assert np.max(np.abs(entry["qh"][..., 0] - q1h.real)) < 40
    assert np.max(np.abs(entry["qh"][..., 1] - q1h.imag)) < 40


def test_pack_entry_at_eight_lanes():
    entry = {
        "perm": np.array([[0, 1, 2, 3]]),
        "mods": np.zeros((1, 4), dtype=np.int64),
        "rdiag": np.zeros((1, 4), dtype=np.int64),
        "roff": np.zeros((1, 6, 2), dtype=np.int64),
        "qh": np.zeros((1, 4, NRX_MAX, 2), dtype=np.int64),
    }
    entry["qh"][0, 1, 7] = [3, -1]
    word = fq.pack_entry(entry)
    width = fq.entry_width(4, NRX_MAX)
    assert width == 11 + 4 * (2 + 3 + 23) + 6 * 48 + 4 * 8 * 36
    lsb = (NRX_MAX + 7) * 36
    assert (word >> lsb) & ((1 << 36) - 1) == ((1 << 18) - 1) << 18 | 3
    assert (word >> (width - 19)) & 0xFF == 0b11100100


# ----------------------------------------------------------------------------
# Rotation over NRX_MAX lanes
# ----------------------------------------------------------------------------
def test_rotation_sums_eight_lanes_and_saturates():
    qh = np.zeros((2, 4, NRX_MAX, 2), dtype=np.int64)
    y = np.zeros((2, NRX_MAX, 2), dtype=np.int64)
    qh[0, 0, :, 0] = 1 << 16
    y[0, :, 0] = np.arange(1, 9) * 1024
    # sum 36 x 2^10 y LSB at s18.16 x s16.0, rounded to s26.6
    assert fd.rotate(qh, y)[0, 0].tolist() == [36 * 1024 * 64, 0]
    # the most negative Q1^H and y on every lane: acc = 8 x 2 x 2^32, c saturates high
    qh[1, :, :, :] = -(1 << 17)
    y[1, :, :] = -(1 << 15)
    c = fd.rotate(qh, y)
    assert c[1, :, 0].tolist() == [0] * 4
    assert c[1, :, 1].tolist() == [(1 << 25) - 1] * 4
    # Re of (2^17 - 1 - j 2^17)(-2^15 - j 2^15) on eight lanes is about -2^36, c saturates low
    qh[1, :, :, 0] = (1 << 17) - 1
    assert fd.rotate(qh, y)[1, :, 0].tolist() == [-(1 << 25)] * 4


def test_full_scale_eight_antennas_fit_without_saturation():
    rng = np.random.default_rng(9)
    n = 300
    h = rng.choice([-(1 << 15), (1 << 15) - 1], size=(n, NRX_MAX, 4, 2))
    y = rng.choice([-(1 << 15), (1 << 15) - 1], size=(n, NRX_MAX, 2))
    entry = entry_of(h, 4, [5] * 4, 16, NRX_MAX)
    qh = entry["qh"]
    acc_re = np.sum(qh[..., 0] * y[:, None, :, 0] - qh[..., 1] * y[:, None, :, 1], axis=-1)
    acc_im = np.sum(qh[..., 0] * y[:, None, :, 1] + qh[..., 1] * y[:, None, :, 0], axis=-1)
    c = fd.rotate(qh, y)
    assert np.array_equal(c[..., 0], (acc_re + 512) >> 10)
    assert np.array_equal(c[..., 1], (acc_im + 512) >> 10)
    assert np.max(np.abs(c)) <= (1 << 17) * 64 * 1.01


# ----------------------------------------------------------------------------
# Full coverage against the fixed-point exhaustive search at eight antennas
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("name,nrx,k", [("iid_qpsk_2ss_8rx_2db", 8, 16), ("iid_16qam_1ss_8rx_4db", 8, 16),
                                        ("iid_qpsk_2ss_6rx_3db", 6, 16)])
def test_full_coverage_equals_exhaustive_at_eight_lanes(name, nrx, k):
    n = 40
    stim = gen.generate(name, n)
    scn = stim.scenario
    rng = np.random.default_rng(gen.seed_of(name) + 1)
    h = gen.fill_channel(stim.h_int, NRX_MAX, "random", rng)
    y = gen.fill_lanes(stim.y_int, NRX_MAX, "random", rng)
    entry = entry_of(h, scn.nss, [scn.mod_bits - 1] * 4, stim.n0_int, nrx)
    meta = fd.uniform_meta(n, scn.nss, k, 0, stim.n0_int)
    res = fd.detect(meta, entry, entry["qh"], y)
    c_root = fd.rotate(entry["qh"], y)
    factor = int(meta["llr_factor"][0])
    width = 2 * scn.mod_bits
    for v in range(n):
        table = exhaustive(entry, c_root, scn.nss, int(meta["ped_shift"][v]), v)
        assert len(table) <= k
        kept = sorted(int(x) for x in res["survivors"]["ped"][v][res["survivors"]["valid"][v]])
        assert kept == sorted(t[0][-1] for t in table)
        for p in range(4 - scn.nss, 4):
            stream = int(entry["perm"][v, p])
            for bit in range(width):
                l0 = min(t[0][-1] for t in table if position_bits(entry, v, t[1])[p][bit] == 0)
                l1 = min(t[0][-1] for t in table if position_bits(entry, v, t[1])[p][bit] == 1)
                d = l1 - l0
                mag = min((abs(d) * factor + (1 << 23)) >> 24, 127)
                assert res["llr"][v, stream, bit] == (mag if d > 0 else -mag)


@pytest.mark.parametrize("name,k", [("iid_qpsk_2ss_8rx_0db", 16), ("iid_16qam_1ss_5rx_2db", 16), ("iid_qpsk_1ss_8rx_m6db", 4)])
def test_float_kbest_with_full_coverage_equals_exhaustive_search(name, k):
    stim = gen.generate(name, 300)
    scn = stim.scenario
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits, k, 0, 64.0)
    hard, levels, metric = fr.exhaustive_search(stim.h, stim.y, stim.n0, scn.nss, scn.mod_bits)
    assert np.array_equal(det.levels, levels) and np.array_equal(det.hard, hard)
    x = gen.symbols_of(levels, scn.nss, scn.mod_bits)
    assert np.allclose(fr.mmse_metric(stim.h, stim.y, stim.n0, x), metric)
    assert np.mean(hard[:, : scn.nss] != stim.bits[:, : scn.nss]) > 0


# ----------------------------------------------------------------------------
# Top level
# ----------------------------------------------------------------------------
def ctx_addr(ctx, offset):
    return top.CTX_BASE + top.CTX_STRIDE * ctx + offset


def mode_word(nss, mods, k, m):
    word = nss | k << 20 | m << 25
    for i, mod in enumerate(mods):
        word |= mod << (4 + 4 * i)
    return word


def program(ctx, nss, mods, k, m, n0, base, length, nrx=None, gen_=0):
    apb = [
        ("W", ctx_addr(ctx, top.R_MODE), mode_word(nss, mods, k, m)),
        ("W", ctx_addr(ctx, top.R_N0), n0),
        ("W", ctx_addr(ctx, top.R_STORE), base | length << 16),
    ]
    if nrx is not None:
        apb.append(("W", ctx_addr(ctx, top.R_NRX), nrx))
    apb.append(("W", ctx_addr(ctx, top.R_ARM), 1 | gen_ << 4))
    return apb


def chan_write(ctx, gen_, beats):
    ops = []
    for tone, columns in enumerate(beats):
        for j, beat in enumerate(columns):
            final = tone == len(beats) - 1 and j == len(columns) - 1
            ops.append(("T", top.make_tuser(ctx, tone, gen_), int(final), beat))
    return ops


def vec_stream(ctx, gen_, tones, beats):
    return [("T", top.make_tuser(ctx, int(t), gen_), int(i == len(beats) - 1), b) for i, (t, b) in enumerate(zip(tones, beats))]


def link_case(nrx, fill, build=top.DEFAULT, nss=4, count=60, seed=0, program_nrx=True):
    """One context detecting ``count`` vectors of an ``nrx``-antenna channel.

    ``seed`` draws the ignored lanes only, so every fill carries the same data.
    """
    name = f"iid_16qam_{nss}ss_{nrx}rx_16db"
    stim = gen.generate(name, 8 + count)
    rng = np.random.default_rng(0)
    lanes = np.random.default_rng(seed)
    length = 8
    h = stim.h_int[:length, :, : build.nss_max]
    tones = rng.integers(0, length, count)
    y = gen.quantize(np.einsum("nrs,ns->nr", stim.h[tones][:, :, :nss], stim.x[length:, :nss]) +
                     gen.complex_normal(rng, (count, nrx), stim.n0))
    apb = program(1, nss, [1] * 4, 8, 1, stim.n0_int, 16, length, nrx if program_nrx else None)
    apb.append(("B", "armed"))
    chan = [("A", "armed")] + chan_write(1, 0, gen.channel_beats(h, build.nrx_max, fill, lanes))
    vec = [("A", "armed")] + vec_stream(1, 0, tones, gen.vector_beats(y, build.nrx_max, fill, lanes))
    return apb, chan, vec


def record_bits(records):
    return [(r.status, None if r.llr is None else r.llr.tolist(), None if r.hard is None else r.hard.tolist())
            for r in records]


@pytest.mark.parametrize("nrx", [1, 4, 5, 7])
def test_garbage_in_ignored_lanes_changes_no_record(nrx):
    nss = min(nrx, 4)
    results = []
    streams = []
    for fill, seed in (("zero", 0), ("random", 0), ("random", 1)):
        apb, chan, vec = link_case(nrx, fill, nss=nss, seed=seed)
        records, _, _ = top.run_checked(apb, chan, vec, orders=1)
        assert [r.status for r in records] == [top.OK] * 60
        results.append(record_bits(records))
        streams.append((chan, vec))
    assert streams[0][0] != streams[1][0] != streams[2][0] and streams[0][1] != streams[1][1] != streams[2][1]
    assert results[0] == results[1] == results[2]


def test_four_antenna_build_equals_eight_lane_build_at_nrx_4():
    apb, chan, vec = link_case(4, "zero")
    wide, _, _ = top.run(apb, chan, vec, top.DEFAULT)
    narrow_build = top.Build(nrx_max=4)
    apb, chan, vec = link_case(4, "zero", build=narrow_build, program_nrx=False)
    narrow, _, _ = top.run(apb, chan, vec, narrow_build)
    assert record_bits(wide) == record_bits(narrow)


def invalid_nrx_case(build, nss, nrx):
    stim = gen.generate("iid_qpsk_1ss_8rx", 4)
    apb = program(0, nss, [0] * 4, 4, 0, 256, 0, 2, nrx)
    apb.append(("B", "armed"))
    h = np.zeros((2, build.nrx_max, build.nss_max, 2), dtype=np.int64)
    chan = [("A", "armed")] + chan_write(0, 0, gen.channel_beats(h, build.nrx_max))
    vec = [("A", "armed")] + vec_stream(0, 0, [0, 1], gen.vector_beats(stim.y_int[:2, : build.nrx_max], build.nrx_max))
    return apb, chan, vec


@pytest.mark.parametrize(
    "build,nss,nrx",
    [(top.DEFAULT, 1, 0), (top.DEFAULT, 1, 9), (top.DEFAULT, 1, 15), (top.DEFAULT, 3, 2), (top.DEFAULT, 4, 1),
     (top.REDUCED, 2, 1), (top.Build(nrx_max=4), 2, 5), (top.ANTENNA_BUILDS["ss1_rx1"], 1, 2)],
)
def test_invalid_nrx_at_commit(build, nss, nrx):
    apb, chan, vec = invalid_nrx_case(build, nss, nrx)
    records, _, model = top.run(apb, chan, vec, build)
    assert [r.status for r in records] == [top.NOCHAN, top.NOCHAN]
    assert model.status & top.ST_MODE and model.counters["mode"] == 1 and model.counters["writes"] == 0
    c = model.contexts[0]
    assert c.state == top.EMPTY and c.failed and c.failed_gen == 0
    assert model.apb_read(ctx_addr(0, top.R_ACTIVE_NRX)) == (build.nrx_max, False)
    assert model.apb_read(ctx_addr(0, top.R_NRX)) == (nrx & 0xF, False)


@pytest.mark.parametrize("build,nss,nrx", [(top.DEFAULT, 4, 4), (top.DEFAULT, 1, 8), (top.REDUCED, 2, 2),
                                           (top.ANTENNA_BUILDS["ss2_rx3"], 2, 3), (top.Build(nrx_max=4), 1, 4)])
def test_valid_nrx_at_commit(build, nss, nrx):
    apb, chan, vec = invalid_nrx_case(build, nss, nrx)
    records, _, model = top.run(apb, chan, vec, build)
    assert [r.status for r in records] == [top.OK, top.OK]
    assert model.counters["mode"] == 0 and model.counters["writes"] == 1
    assert model.apb_read(ctx_addr(0, top.R_ACTIVE_NRX)) == (nrx, False)
    assert not np.any(records[0].entry["qh"][:, nrx:])


def test_nrx_is_committed_with_the_write():
    build = top.DEFAULT
    rng = np.random.default_rng(3)
    h = garbage_channel(rng, 2)
    beats = gen.channel_beats(h, NRX_MAX)
    y = gen.vector_beats(rng.integers(-3000, 3000, size=(4, NRX_MAX, 2)), NRX_MAX)
    apb = program(0, 2, [1] * 4, 4, 0, 256, 0, 2, nrx=3)
    apb += [("B", "first"), ("A", "first_read"), ("W", ctx_addr(0, top.R_NRX), 6), ("B", "unarmed"),
            ("A", "second_read"), ("W", ctx_addr(0, top.R_ARM), 1 | 2 << 4), ("B", "armed")]
    chan = [("A", "first")] + chan_write(0, 0, beats) + [("A", "unarmed")] + chan_write(0, 1, beats)
    chan += [("A", "armed")] + chan_write(0, 2, beats)
    vec = [("A", "first")] + vec_stream(0, 0, [0, 1], y[:2]) + [("B", "first_read")]
    vec += [("A", "unarmed")] + vec_stream(0, 1, [0, 1], y[2:]) + [("B", "second_read")]
    vec += [("A", "armed")] + vec_stream(0, 2, [0, 1], y[:2])
    records, _, model = top.run_checked(apb, chan, vec, build, orders=2)
    assert [r.status for r in records] == [top.OK] * 6
    for record, nrx in zip(records, [3, 3, 3, 3, 6, 6]):
        assert record.mode.nrx == nrx
        assert not np.any(record.entry["qh"][:, nrx:]) and np.any(record.entry["qh"][:, nrx - 1])
    assert model.apb_read(ctx_addr(0, top.R_ACTIVE_NRX)) == (6, False)


# ----------------------------------------------------------------------------
# Registers and builds
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("build", [top.DEFAULT, top.REDUCED, *top.ANTENNA_BUILDS.values()])
def test_nrx_registers_and_build(build):
    model = top.Model(build)
    assert model.apb_read(top.BUILD)[0] >> 4 & 0xF == build.nrx_max
    assert model.apb_read(top.BUILD)[0] & 7 == build.nss_max
    for ctx in range(top.NCTX):
        assert model.apb_read(ctx_addr(ctx, top.R_NRX)) == (build.nrx_max, False)
        assert model.apb_read(ctx_addr(ctx, top.R_ACTIVE_NRX)) == (build.nrx_max, False)
    assert model.apb_write(ctx_addr(1, top.R_NRX), 0xFFFFFFF3) is False
    assert model.apb_read(ctx_addr(1, top.R_NRX)) == (3, False)
    assert model.apb_read(ctx_addr(1, top.R_ACTIVE_NRX)) == (build.nrx_max, False)
    assert model.apb_write(ctx_addr(1, top.R_ACTIVE_NRX), 2) is True


def test_latency_of_the_builds():
    rotation = {b: b.latency - top.Build(b.nss_max, b.k_max, b.tones, b.llr_w, max(b.nss_max, 4)).latency
                for b in [top.DEFAULT, top.REDUCED, *top.ANTENNA_BUILDS.values()]}
    assert all(extra == int(b.nrx_max > 4) for b, extra in rotation.items())
    assert top.DEFAULT.latency == top.Build(nrx_max=4).latency + 1
    with pytest.raises(ValueError):
        top.Build(nss_max=4, nrx_max=3)
    with pytest.raises(ValueError):
        top.Build(nrx_max=9)


def test_qr_latency_follows_the_elements():
    for build in [top.DEFAULT, top.REDUCED, *top.ANTENNA_BUILDS.values()]:
        m = build.nrx_max
        rows_behind = 19 * (m - 1) if m <= 4 else 78 + 19 * (m - 5)
        # input, zeroing to permutation, element inputs, two steps, trailing words, output stage, entry
        assert build.qr_latency == 1 + 8 + rows_behind + build.nss_max * (1 + 19 + 19 + 1) + 4 + 1
