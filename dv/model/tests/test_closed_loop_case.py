# ----------------------------------------------------------------------------
# test_closed_loop_case.py: the closed loop's second pass as a top-level case
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import loop_sweep  # noqa: E402
from dmd_model import gen, ldpc, loop, make_case, top  # noqa: E402

CASES = make_case.load_cases()
NAME = "prior_closed_loop_pass2"
CODEWORDS = CASES.LOOP_CODEWORDS
COUNT = CODEWORDS * loop.VECTORS_PER_CODEWORD
USED = slice(0, 2 * loop.MOD_BITS)


@pytest.fixture(scope="module")
def case():
    return CASES.SCENARIOS[NAME](NAME)


@pytest.fixture(scope="module")
def passes(case):
    """Model records of the case, split into the first and the second pass."""
    phases = make_case.case_phases(case)
    assert len(phases) == 1
    records, _, _ = top.run(*phases[0][:3], case.build, phases[0][3])
    assert [r.status for r in records] == [top.OK] * (2 * COUNT)
    return records[:COUNT], records[COUNT:]


@pytest.fixture(scope="module")
def reference():
    _, _, snr_db, _ = loop_sweep.plan_setting()
    return loop.run(CODEWORDS, snr_db, name=NAME)


def llrs(records):
    return np.stack([r.llr for r in records])


# ----------------------------------------------------------------------------
# Generation
# ----------------------------------------------------------------------------
def test_case_files_are_deterministic(tmp_path):
    folders = [tmp_path / "first", tmp_path / "second"]
    for folder in folders:
        make_case.write_case(CASES.SCENARIOS[NAME](NAME), folder)
    names = sorted(p.name for p in folders[0].iterdir())
    assert names == sorted(p.name for p in folders[1].iterdir())
    assert {"config.txt", "vec.txt", "prior.txt", "pairing.txt", "expect.txt"} <= set(names)
    for file in names:
        assert (folders[0] / file).read_bytes() == (folders[1] / file).read_bytes(), file


def test_case_takes_the_plan_setting(case):
    k, m, snr_db, _ = loop_sweep.plan_setting()
    writes = {op[1]: op[2] for op in case.apb if op[0] == "W"}
    mode = CASES.mode_value(loop.NSS, [CASES.QAM64] * loop.NSS, k, m)
    assert writes[CASES.ctx_addr(0, top.R_MODE)] == mode
    assert writes[CASES.ctx_addr(0, top.R_N0)] == int(gen.quantize_n0(gen.n0_of_snr(snr_db)))
    llr = writes[CASES.ctx_addr(0, top.R_LLR)]
    assert (llr & 0xFF, llr >> 8 & 0x7F, llr >> CASES.EXT_BIT & 1) == (loop.LLR_SCALE, loop.CLIP, 1)


def test_pairing_first_pass_clear_second_pass_takes_every_beat(case):
    vectors = [op for op in case.vec if op[0] == "T"]
    beats = [op for op in case.prior if op[0] == "T"]
    flags = [top.field(op[1], top.VEC_PRIOR_BIT, 1) for op in vectors]
    assert flags == [0] * COUNT + [1] * COUNT
    assert [op[1] for op in beats] == [op[1] & 0x7FFF for op in vectors[COUNT:]]
    assert sum(op[2] for op in beats) == CODEWORDS


# ----------------------------------------------------------------------------
# Replay of the closed loop
# ----------------------------------------------------------------------------
def test_beats_carry_the_decoder_priors_of_the_loop(case, reference):
    beats = [op for op in case.prior if op[0] == "T"]
    sent = np.stack([top.prior_llrs(op[3], case.build) for op in beats])
    assert np.array_equal(sent, reference.priors)
    assert np.any(np.abs(reference.priors) == loop.CLIP)


def test_records_of_both_passes_decode_as_the_loop(passes, reference):
    for records, decoded in zip(passes, (reference.first, reference.second)):
        assert np.array_equal(loop.decode_llrs(llrs(records)).posterior, decoded.posterior)


def test_second_pass_decodes_no_worse(passes, reference):
    # Six codewords give no BER estimate, so this holds for the case's seed
    # alone. The seed must leave errors after the first pass, or the
    # comparison would be zero against zero.
    first, second = (loop.decode_llrs(llrs(records)) for records in passes)
    errors = [np.sum(d.hard[:, : ldpc.K] != reference.info, axis=1) for d in (first, second)]
    assert np.count_nonzero(errors[0]) >= 1
    assert loop.information_ber(second, reference.info) <= loop.information_ber(first, reference.info)
    assert np.all(errors[1] <= errors[0])


def test_second_pass_hard_decisions_improve(passes, reference):
    bits = loop.to_vectors(ldpc.encode(reference.info))[:, : loop.NSS, USED]
    hard = [np.stack([r.hard for r in records])[:, : loop.NSS, USED] for records in passes]
    first, second = (float(np.mean(h != bits)) for h in hard)
    assert (first, second) == reference.detector_ber
    assert second < first
