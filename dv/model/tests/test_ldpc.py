# ----------------------------------------------------------------------------
# test_ldpc.py: the project's LDPC code and its min-sum decoder
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import gen, ldpc  # noqa: E402


def test_code_shape_rate_and_degrees():
    shifts = ldpc.base_matrix()
    assert shifts.shape == (12, 24)
    assert np.all((shifts >= -1) & (shifts < ldpc.LIFT))
    h = ldpc.code().h
    assert h.shape == (ldpc.N - ldpc.K, ldpc.N) and ldpc.N == 648 and ldpc.K == 324
    assert set(h[:, : ldpc.K].sum(axis=0).tolist()) == {3}
    assert np.all(np.sum(h[:, ldpc.K :], axis=0) >= 2)


def test_no_four_cycles():
    h = ldpc.code().h.astype(np.int64)
    overlap = h @ h.T
    np.fill_diagonal(overlap, 0)
    assert overlap.max() <= 1


def test_encoded_words_satisfy_every_check():
    rng = np.random.default_rng(gen.seed_of("ldpc_encode"))
    info = rng.integers(0, 2, (200, ldpc.K))
    words = ldpc.encode(info)
    assert np.array_equal(words[:, : ldpc.K], info)
    assert np.all(ldpc.syndrome_ok(words))
    flipped = words.copy()
    flipped[np.arange(200), rng.integers(0, ldpc.N, 200)] ^= 1
    assert not np.any(ldpc.syndrome_ok(flipped))


def test_decoder_corrects_a_noisy_channel():
    rng = np.random.default_rng(gen.seed_of("ldpc_decode"))
    info = rng.integers(0, 2, (200, ldpc.K))
    words = ldpc.encode(info)
    sigma = 0.7
    received = 1 - 2 * words + sigma * rng.standard_normal(words.shape)
    channel = 2 * received / sigma**2
    out = ldpc.decode(channel)
    assert np.mean((channel < 0) != words) > 0.05
    assert np.array_equal(out.hard, words)
    assert np.allclose(out.extrinsic, out.posterior - channel)
