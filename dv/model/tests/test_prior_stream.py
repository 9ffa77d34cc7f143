# ----------------------------------------------------------------------------
# test_prior_stream.py: pairing and registers of the prior stream model
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import make_case, top  # noqa: E402

CASES = make_case.load_cases()


def run_case(name):
    """Records and pairing of every phase of a scenario."""
    case = CASES.SCENARIOS[name](name)
    records, pairing = [], []
    for apb, chan, vec, prior in make_case.case_phases(case):
        phase, _, model = top.run(apb, chan, vec, case.build, prior)
        records += phase
        pairing += model.pairing
    return case, records, pairing


def statuses(records):
    return [r.status for r in records]


# ----------------------------------------------------------------------------
# Pairing, drop and realignment (Interface Specification, section 5.4)
# ----------------------------------------------------------------------------
def test_repeated_beat_drops_through_tlast_and_realigns():
    _, records, pairing = run_case("prior_repeated_beat")
    # the third vector takes the copy of the second beat; beats 2 to 5 are
    # dropped and vectors 3 to 5 realign up to the tlast vector
    assert statuses(records[:6]) == [top.OK, top.OK] + [top.PRIOR] * 4
    assert [p[0] for p in pairing[:6]] == ["T", "T", "M", "N", "N", "N"]
    assert pairing[2][1] == 4
    assert statuses(records[6:]) == [top.OK] * (len(records) - 6)
    assert all(p[0] == "T" for p in pairing[6:])


def test_lost_beat_mid_packet():
    _, records, pairing = run_case("prior_lost_beat_mid")
    assert [p[0] for p in pairing[:6]] == ["T", "T", "M", "N", "N", "N"]
    assert pairing[2][1] == 2
    assert statuses(records[6:]) == [top.OK] * (len(records) - 6)


def test_lost_last_beat_expires_without_failing_the_generation():
    _, records, pairing = run_case("prior_lost_beat_end")
    assert statuses(records[:6]) == [top.OK] * 5 + [top.PRIOR]
    assert pairing[5] == ["N", 0]
    # the next pass of the same generation is detected
    assert statuses(records[6:]) == [top.OK] * (len(records) - 6)


def test_error_outcomes_take_their_beats():
    _, records, pairing = run_case("prior_error_records")
    assert statuses(records[3:7]) == [top.RANGE, top.STALE, top.HOLD, top.NOCHAN]
    assert statuses(records[7:10]) == [top.OK] * 3
    # an expiry on a mismatched beat: PRIOR record, generation failed
    assert statuses(records[10:]) == [top.PRIOR, top.NOCHAN]
    assert [p[0] for p in pairing] == ["T"] * 10 + ["M", "T"]


def test_mismatch_of_each_field():
    _, records, pairing = run_case("prior_tuser_mismatch")
    kinds = [p[0] for p in pairing]
    assert kinds.count("M") == 4
    # a mismatched last beat carries tlast, so nothing is dropped after it
    assert pairing[kinds.index("M", len(kinds) - 10)][1] == 0
    # a vector of another context with PRIOR clear is never affected
    for record, entry in zip(records, pairing):
        if entry[0] == "-":
            assert record.status == top.OK


def test_pairing_is_written_for_every_vector(tmp_path):
    case = CASES.SCENARIOS["prior_tuser_mismatch"]("prior_tuser_mismatch")
    make_case.write_case(case, tmp_path)
    lines = [line for line in (tmp_path / "pairing.txt").read_text().splitlines() if not line.startswith("#")]
    vectors = [line for line in (tmp_path / "vec.txt").read_text().splitlines()
               if line and line.split()[0] not in ("#", "A", "B", "G", "P")]
    assert len(lines) == len(vectors)
    beats = [line.split() for line in (tmp_path / "prior.txt").read_text().splitlines()
             if line and line.split()[0] not in ("#", "A", "B", "G", "P")]
    assert all(len(words[2]) == case.build.prior_data_w // 4 for words in beats)


# ----------------------------------------------------------------------------
# Equal records
# ----------------------------------------------------------------------------
def test_zero_priors_equal_prior_clear():
    case, records, _ = run_case("prior_zero_equals_clear")
    words = [top.record_words(r, case.build)[2] for r in records]
    count = len(words) // 4
    for copy in range(1, 4):
        assert words[copy * count : (copy + 1) * count] == words[:count]


def test_hard_decisions_equal_in_both_modes():
    _, records, _ = run_case("prior_ext_and_app")
    for start in range(0, len(records), 60):
        app, ext = records[start : start + 30], records[start + 30 : start + 60]
        for a, e in zip(app, ext):
            assert np.array_equal(a.hard, e.hard)


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
def test_prior_gain_of_reset_mode_and_limits():
    assert top.prior_gain(256, 16) == 0x1000
    assert top.prior_gain(1 << 31, 0) == top.GAIN_MAX
    model = top.Model()
    assert model.apb_read(top.CTX_BASE + top.R_PRIOR_GAIN) == (0x1000, False)
    assert not model.apb_write(top.CTX_BASE + top.R_LLR, 0x1FFFF)
    assert model.apb_read(top.CTX_BASE + top.R_LLR)[0] == 0x17FFF
    assert model.apb_read(top.CTX_BASE + top.R_PRIOR_GAIN)[0] == top.prior_gain(256, 255)
    assert model.apb_read(0x04C) == (0, False)
    model.status = 0x7F
    model.apb_write(top.STATUS, top.ST_PRIOR)
    assert model.apb_read(top.STATUS)[0] == 0x3F


def test_prior_beat_round_trip():
    llrs = np.arange(-128, -128 + 48).reshape(4, 12)
    assert np.array_equal(top.prior_llrs(top.prior_word(llrs, top.DEFAULT), top.DEFAULT), llrs)
