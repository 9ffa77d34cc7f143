# ----------------------------------------------------------------------------
# test_top.py: checks of the transaction-level model and the case writer
# ----------------------------------------------------------------------------
import re
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import floatref as fr  # noqa: E402
from dmd_model import make_case, top  # noqa: E402

CASES = make_case.load_cases()


def detect_case(case):
    records, reads, model = top.run_checked(case.apb, case.chan, case.vec, case.build, orders=1)
    return records, reads, model


def float_hard(link, records, vec_ops, k, m):
    """Floating-point K-best hard bits of the records' vectors."""
    beats = [op for op in vec_ops if op[0] == "T"]
    tones = np.array([top.tuser_fields(op[1])[1] for op in beats])
    rows = link.h_int.shape[1]
    y = np.stack([top.samples_of(op[3])[:rows] for op in beats])
    h = np.zeros((len(tones), rows, 4, 2), dtype=np.int64)
    h[:, :, : link.h_int.shape[2]] = link.h_int[tones]
    det = fr.kbest_detect(
        (h[..., 0] + 1j * h[..., 1]) / 4096.0,
        (y[..., 0] + 1j * y[..., 1]) / 4096.0,
        link.n0_int / float(1 << 24),
        link.nss,
        [b + 1 for b in link.mods[: link.nss]],
        k,
        m,
        64.0,
    )
    return det.hard


# ----------------------------------------------------------------------------
# Records against the floating-point detector
# ----------------------------------------------------------------------------
@pytest.mark.parametrize(
    "nss,mods,k,m,snr_db",
    [(1, [0], 2, 0, 12.0), (2, [3, 0], 8, 1, 30.0), (3, [1, 2, 0], 6, 2, 28.0), (4, [1] * 4, 6, 3, 22.0)],
)
def test_records_follow_float_kbest(nss, mods, k, m, snr_db):
    case = CASES.Case(f"float_check_{nss}_{k}_{m}")
    link = CASES.Link(case, nss, mods, snr_db, 16)
    case.program(2, link, k=k, m=m, base=100, arm_gen=3)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(2, 3, link)
    case.vec_wait("configured")
    case.vectors(2, 3, link, 300, last=100)
    records, _, _ = detect_case(case)
    assert all(r.status == top.OK for r in records)
    hard = np.stack([r.hard for r in records])
    expected = float_hard(link, records, case.vec, k, m)
    agree = 0
    total = 0
    for s in range(nss):
        width = 2 * (link.mods[s] + 1)
        agree += np.sum(hard[:, s, :width] == expected[:, s, :width])
        total += hard.shape[0] * width
        assert np.all(hard[:, s, width:] == 0)
    assert np.all(hard[:, nss:] == 0)
    assert agree / total > 0.995


def test_label_map_applies_per_stream():
    case = CASES.Case("label_map_check")
    link = CASES.Link(case, 2, [1, 0], 30.0, 8)
    label_map = [1, 0, 3, 2, 11, 10, 9, 8, 7, 6, 5, 4]
    case.program(0, link, k=4, m=0, label_map=label_map, label_inv=0b000000001001, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.vec_wait("configured")
    case.vectors(0, 0, link, 100)
    records, _, _ = detect_case(case)
    natural = float_hard(link, records, case.vec, 4, 0)
    hard = np.stack([r.hard for r in records])
    llr = np.stack([r.llr for r in records])
    for s, b in ((0, 2), (1, 1)):
        for k, source in enumerate(label_map):
            if source >= 2 * b:
                assert np.all(hard[:, s, k] == 0) and np.all(llr[:, s, k] == 0)
                continue
            bit = natural[:, s, source] ^ (1 if k in (0, 3) else 0)
            assert np.mean(hard[:, s, k] == bit) > 0.99
            # a positive LLR favours 0 after the inversion too
            strong = np.abs(llr[:, s, k]) > 2
            assert np.all((llr[strong, s, k] < 0) == (hard[strong, s, k] == 1))


# ----------------------------------------------------------------------------
# Admission, errors and statistics
# ----------------------------------------------------------------------------
def test_stale_and_hold_statuses():
    case = CASES.SCENARIOS["stale_and_hold"]("stale_and_hold")
    records, _, model = detect_case(case)
    statuses = [r.status for r in records]
    assert statuses[10:16] == [top.STALE] * 4 + [top.RANGE] * 2
    assert statuses[26:32] == [top.HOLD] + [top.NOCHAN] * 5
    assert statuses.count(top.OK) == 40
    tlast = [r for r in records if r.last]
    assert [r.stats[:2] for r in tlast] == [(26, 6), (6, 6), (20, 0)]
    assert model.counters["hold"] == 1 and model.counters["nochan"] == 5
    for r in records:
        if r.status != top.OK:
            tuser, _, tdata = top.record_words(r, case.build)
            assert tdata == 0 and (tuser >> 15) & 7 == r.status


def test_malformed_write_counts():
    case = CASES.SCENARIOS["malformed_writes"]("malformed_writes")
    records, _, model = detect_case(case)
    assert model.counters["chan"] == 6
    assert model.counters["mode"] == 2
    assert model.counters["writes"] == 8
    assert model.counters["hold"] == 0
    cut = [r for r in records if r.ctx == 2 and r.gen == 2]
    assert [(r.status, r.last) for r in cut] == [(top.NOCHAN, 1)]


def hold_case(name, cut):
    """Context 0 opens a write and its next-generation vector waits for it."""
    case = CASES.Case(name)
    link = CASES.Link(case, 1, [0], 10.0, 4)
    case.program(0, link, k=2, m=0, arm_gen=0)
    case.program(1, link, k=2, m=0, base=8, arm_gen=0)
    case.write(top.HOLD_LIMIT, 16)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.chan_post("written")
    case.chan_wait("gen0_done")
    case.chan_beats(0, 1, link.beats(0, 1)[:2], tlast=False)
    if cut:
        case.chan_write(1, 0, link)
    case.chan_post("open")
    case.vec_wait("written")
    case.vectors(0, 0, link, 2)
    case.vec_post("gen0_done")
    case.vec_wait("open")
    case.vectors(0, 1, link, 1)
    return case


def test_hold_waits_for_open_write():
    case = hold_case("hold_open_write", cut=False)
    with pytest.raises(top.CaseError, match="deadlock"):
        top.run(case.apb, case.chan, case.vec)


def test_cut_write_answers_nochan():
    case = hold_case("hold_cut_write", cut=True)
    records, _, model = top.run_checked(case.apb, case.chan, case.vec, orders=4)
    assert [r.status for r in records] == [top.OK, top.OK, top.NOCHAN]
    assert model.counters["hold"] == 0 and model.counters["chan"] == 1


def test_packet_counts_saturate():
    model = top.Model()
    model.contexts[1].pkt_vectors = top.STAT_MAX - 1
    for last in (0, 0, 1):
        model.records.append(top.Record(1, 0, 0, last, top.STALE))
    model.flush()
    assert model.records[-1].stats == (top.STAT_MAX, 3, 0)
    assert model.contexts[1].pkt_vectors == 0


def test_timing_dependent_case_is_refused():
    # old-generation vectors after the next write with no barrier between
    case = CASES.Case("timing_dependent")
    link = CASES.Link(case, 1, [0], 10.0, 4)
    case.program(0, link, k=2, m=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.chan_write(0, 1, link)
    case.vec_wait("configured")
    case.vectors(0, 0, link, 20)
    case.vectors(0, 1, link, 5)
    with pytest.raises(top.CaseError):
        top.run_checked(case.apb, case.chan, case.vec, case.build, orders=8)


def test_wrong_read_expectation_is_refused():
    case = CASES.Case("wrong_read")
    case.read(top.ID, 0x12345678)
    with pytest.raises(top.CaseError):
        top.run(case.apb, case.chan, case.vec)


# ----------------------------------------------------------------------------
# Words and files
# ----------------------------------------------------------------------------
def test_record_word_layout():
    build = top.DEFAULT
    record = top.Record(3, 0x5A5, 2, 1, top.OK)
    record.llr = np.zeros((4, 12), dtype=np.int64)
    record.hard = np.zeros((4, 12), dtype=np.int64)
    record.llr[0, 0] = -1
    record.llr[3, 11] = 5
    record.hard[1, 2] = 1
    record.stats = (7, 1, 65535)
    tuser, tlast, tdata = top.record_words(record, build)
    assert tlast == 1
    assert tuser & 3 == 3 and (tuser >> 2) & 0x7FF == 0x5A5 and (tuser >> 13) & 3 == 2
    assert (tuser >> 18) & 0xFFFF == 7 and (tuser >> 34) & 0xFFFF == 1 and tuser >> 50 == 0xFFFF
    assert tdata & 0xFF == 0xFF
    assert (tdata >> (47 * 8)) & 0xFF == 5
    assert tdata >> (48 * 8) == 1 << 14
    assert build.rec_data_w == 432


def test_latency_follows_the_specification():
    text = (Path(__file__).resolve().parents[3] / "doc" / "algorithm.rst").read_text()
    table = text[text.index("\n8 Latency") :]
    rows = {}
    for line in table.splitlines():
        match = re.match(r"^(Default|Reduced|4 streams, 4 antennas)\b.*?\s(\d+)\s+(\d+)\s*$", line)
        if match:
            rows[match[1]] = int(match[3])
    assert rows == {
        "Default": top.DEFAULT.latency,
        "Reduced": top.REDUCED.latency,
        "4 streams, 4 antennas": top.Build(nrx_max=4).latency,
    }


def test_beat_round_trip():
    samples = np.array([[1, -1], [-32768, 32767], [0, 5], [-7, 0], [32767, -32768], [2, 3], [0, 0], [-1, -1]])
    assert np.array_equal(top.samples_of(top.beat_of(samples)), samples)
    assert top.beat_of(samples) >> 255 == 1
    assert np.array_equal(top.samples_of(top.beat_of(samples[:4]), 4), samples[:4])
    assert top.tuser_fields(top.make_tuser(2, 2047, 3)) == (2, 2047, 3)


@pytest.mark.parametrize("name", ["qpsk_1ss_smoke", "apb_errors", "arm_gen_mismatch", "empty_ctx_hold"])
def test_case_folder(name, tmp_path):
    case = CASES.SCENARIOS[name](name)
    records = make_case.write_case(case, tmp_path)
    config = dict(line.split(None, 1) for line in (tmp_path / "config.txt").read_text().splitlines() if not line.startswith("#"))
    assert config["build"] == "default"
    assert int(config["records"]) == len(records) == int(config["vectors"])
    expect = [line for line in (tmp_path / "expect.txt").read_text().splitlines() if not line.startswith("#")]
    assert len(expect) == len(records)
    for line in expect:
        tuser, tlast, tdata = line.split()
        assert len(tuser) == 17 and tlast in ("0", "1") and len(tdata) == 108
    for stream in ("chan.txt", "vec.txt"):
        for line in (tmp_path / stream).read_text().splitlines():
            words = line.split()
            if words[0] not in ("#", "A", "B", "G"):
                assert len(words[0]) == 4 and len(words[2]) == 8 * case.build.nrx_max
                assert len(words) == 3 or 1 <= int(words[3]) <= case.build.nrx_max
    apb = (tmp_path / "apb.txt").read_text()
    assert "None" not in apb


def test_reset_phases_start_from_reset(tmp_path):
    case = CASES.SCENARIOS["reset_mid_traffic"]("reset_mid_traffic")
    records = make_case.write_case(case, tmp_path)
    files = {}
    for name in ("apb", "chan", "vec", "expect"):
        lines = [line for line in (tmp_path / f"{name}.txt").read_text().splitlines() if not line.startswith("#")]
        assert lines.count("reset") == 1
        files[name] = lines
    # the second phase opens with a channel beat for the reset mode
    first = files["chan"][files["chan"].index("reset") + 1].split()
    assert len(first) in (3, 4) and top.tuser_fields(int(first[0], 16)) == (0, 0, 0)
    assert len(first[2]) == 8 * case.build.nrx_max
    split = files["expect"].index("reset")
    assert split == 91 and len(records) == 131
    # packet counts of context 0 restart in the second phase
    second = records[split:]
    assert [r.stats for r in second if r.last][0][:2] == (20, 0)
    assert all(r.status == top.OK for r in second)


# ----------------------------------------------------------------------------
# Full-coverage scenarios against a fixed-point exhaustive search
# ----------------------------------------------------------------------------
PED_MAX = (1 << 18) - 1


def plain_increment(c, r, a, shift):
    m = np.abs(c - r * a) >> (shift >> 1)
    return np.minimum(PED_MAX, (m * m) >> (12 + (shift & 1)))


def exhaustive_records(record):
    """``[(ped, levels by position)]`` of every level vector of a record."""
    from itertools import product

    from dmd_model import constellation as cst
    from dmd_model import fixed_det as fd

    entry, mode = record.entry, record.mode
    shift = fd.noise_terms(mode.n0)[1]
    c0 = fd.rotate(entry["qh"][None], record.y[None])[0]
    positions = list(range(3, 3 - mode.nss, -1))
    axes = [list(product(cst.levels(int(entry["mods"][p]) + 1), repeat=2)) for p in positions]
    out = []
    for combo in product(*axes):
        c = c0.copy()
        ped = 0
        for p, (a_re, a_im) in zip(positions, combo):
            r = int(entry["rdiag"][p])
            ped = min(PED_MAX, ped + int(plain_increment(int(c[p, 0]), r, a_re, shift)))
            ped = min(PED_MAX, ped + int(plain_increment(int(c[p, 1]), r, a_im, shift)))
            for i in range(p):
                r_re, r_im = (int(x) for x in entry["roff"][p * (p - 1) // 2 + i])
                c[i, 0] = max(-(1 << 25), min((1 << 25) - 1, int(c[i, 0]) - r_re * a_re + r_im * a_im))
                c[i, 1] = max(-(1 << 25), min((1 << 25) - 1, int(c[i, 1]) - r_im * a_re - r_re * a_im))
        out.append((ped, dict(zip(positions, combo))))
    return out


def natural_bits(entry, levels):
    from dmd_model import constellation as cst

    bits = {}
    for p, (a_re, a_im) in levels.items():
        b = int(entry["mods"][p]) + 1
        bits[int(entry["perm"][p])] = cst.stream_bits(np.array(a_re), np.array(a_im), b).tolist()
    return bits


def test_full_coverage_case_equals_exhaustive():
    case = CASES.SCENARIOS["full_coverage_1ss"]("full_coverage_1ss")
    records, _, _ = detect_case(case)
    checked = 0
    for record in records[::4]:
        if record.mode.mods[0] > 2:
            continue
        table = exhaustive_records(record)
        best = min(t[0] for t in table)
        winners = [t[1] for t in table if t[0] == best]
        if len(winners) > 1:
            continue
        bits = natural_bits(record.entry, winners[0])[0]
        assert record.hard[0, : len(bits)].tolist() == bits
        checked += 1
    assert checked > 50


def test_qpsk_2ss_k16_case_llrs_equal_exhaustive():
    from dmd_model import fixed_det as fd

    case = CASES.SCENARIOS["qpsk_2ss_k16"]("qpsk_2ss_k16")
    records, _, _ = detect_case(case)
    for record in records[::5]:
        table = exhaustive_records(record)
        factor = fd.noise_terms(record.mode.n0)[2] * record.mode.llr_scale
        labelled = [(ped, natural_bits(record.entry, levels)) for ped, levels in table]
        for stream in (0, 1):
            for bit in (0, 1):
                l0 = min(ped for ped, bits in labelled if bits[stream][bit] == 0)
                l1 = min(ped for ped, bits in labelled if bits[stream][bit] == 1)
                mag = min(127, (abs(l1 - l0) * factor + (1 << 23)) >> 24)
                assert record.llr[stream, bit] == (mag if l1 > l0 else -mag)


def test_reduced_build_records_follow_float_kbest():
    build = top.Build(2, 4, 128, 8)
    case = CASES.Case("reduced_float_check", build)
    link = CASES.Link(case, 2, [1, 2], 26.0, 16)
    case.program(1, link, k=4, m=1, base=100, arm_gen=1)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(1, 1, link)
    case.vec_wait("configured")
    case.vectors(1, 1, link, 200, last=50)
    records, _, _ = detect_case(case)
    assert build.config_name == "reduced" and build.rec_data_w == 216
    hard = np.stack([r.hard for r in records])
    expected = float_hard(link, records, case.vec, 4, 1)
    assert hard.shape[1] == 2
    assert np.mean(hard[:, 0, :4] == expected[:, 0, :4]) > 0.99
    assert np.mean(hard[:, 1, :6] == expected[:, 1, :6]) > 0.99


def test_wait_lines_and_sink_stalls(tmp_path):
    case = CASES.Case("wait_lines")
    link = CASES.Link(case, 1, [CASES.QPSK], 10.0, 8)
    case.program(0, link, k=2, m=0, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.apb_post("ready")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.vec_wait("ready")
    case.sink_stall("hold_sink", 300, 4)
    case.vec_post("hold_sink")
    case.vec_pace(0)
    case.vectors(0, 0, link, 3, last="none")
    case.vec_pace(0, 1)
    case.vectors(0, 0, link, 1)
    case.reset_after = ("hold_sink", 200)
    case.apb_count("REC", 4)

    # the stream's P is no operation, the host's P still polls
    records = make_case.write_case(case, tmp_path)
    assert [r.status for r in records] == [top.OK] * 4
    vec = [line for line in (tmp_path / "vec.txt").read_text().splitlines() if not line.startswith("#")]
    assert vec[1:3] == ["B hold_sink", "P 0"] and "P 0 1" in vec
    config = (tmp_path / "config.txt").read_text().splitlines()
    assert "sink_stall hold_sink 300 4" in config and "reset_after hold_sink 200" in config
    assert (tmp_path / "apb.txt").read_text().count("\nP ") == 1


def test_case_cycle_spans(tmp_path):
    case = CASES.SCENARIOS["chan_store_edges"]("chan_store_edges")
    make_case.write_case(case, tmp_path / "good")
    lines = (tmp_path / "good" / "config.txt").read_text().splitlines()
    spans = [line.split()[1:] for line in lines if line.startswith("cycles ")]
    assert ["0", "upper_first", "upper_commit", "3", "3"] in spans
    assert ["0", "upper_last", "lower_first", "1", "1"] in spans
    assert ["0", "lower_commit", "lower_last", "158", "158"] in spans

    # a span must name barriers that its phase posts
    case.cycles("upper_first", "nowhere", 0, 1)
    with pytest.raises(top.CaseError):
        make_case.write_case(case, tmp_path / "bad")


def test_qr_latency_of_the_builds():
    for build in [top.DEFAULT, top.REDUCED, top.Build(nrx_max=4), *top.ANTENNA_BUILDS.values()]:
        assert CASES.qr_latency(build) == build.qr_latency
