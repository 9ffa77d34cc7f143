# ----------------------------------------------------------------------------
# loop.py: closed loop of detection and LDPC decoding
# ----------------------------------------------------------------------------
"""Two passes of detection and decoding over the project's LDPC code.

Codewords of ``ldpc`` are interleaved by one fixed permutation and carried
24 bits a vector on four streams of 64-QAM over i.i.d. Rayleigh 4x4
channels, natural bit order in every stream. The fixed-point model detects
each vector (K 8, M 2), the decoder takes its LLRs in nats, and the
decoder's extrinsic output, quantized to the record's LLR units, is the
prior of a second detection pass with EXT set. The second pass's extrinsic
LLRs are decoded again.
"""

from dataclasses import dataclass

import numpy as np

from . import constellation as cst
from . import fixed_det as fd
from . import fixed_qrd as fq
from . import gen, ldpc

NSS = 4
MOD_BITS = 3
K_BEST = 8
M_ZF = 2
LLR_SCALE = 16
CLIP = 127
LLR_W = 8
BITS_PER_VECTOR = NSS * 2 * MOD_BITS
VECTORS_PER_CODEWORD = ldpc.N // BITS_PER_VECTOR
INTERLEAVER_SEED_NAME = "loop_interleaver_n648"


def scenario_name(snr_db):
    """Scenario of the loop at an SNR."""
    return f"loop_iid_64qam_4ss_{snr_db:g}db".replace(".", "p")


def interleaver():
    """Position in the codeword of each transmitted bit."""
    return np.random.default_rng(gen.seed_of(INTERLEAVER_SEED_NAME)).permutation(ldpc.N)


def to_vectors(codeword_values):
    """Values per codeword bit ``(c, N)`` to natural bits per vector ``(c * 27, NSS_MAX, 12)``."""
    sent = np.asarray(codeword_values)[:, interleaver()]
    per_vector = sent.reshape(-1, NSS, 2 * MOD_BITS)
    out = np.zeros((per_vector.shape[0], gen.NSS_MAX, gen.BITS_MAX), dtype=per_vector.dtype)
    out[:, :NSS, : 2 * MOD_BITS] = per_vector
    return out


def to_codewords(vector_values):
    """Inverse of ``to_vectors``."""
    sent = np.asarray(vector_values)[:, :NSS, : 2 * MOD_BITS].reshape(-1, ldpc.N)
    out = np.empty_like(sent)
    out[:, interleaver()] = sent
    return out


@dataclass
class LoopResult:
    """Both passes of a loop run.

    ``info`` ``(c, K)`` are the information bits, ``stimulus`` the vectors,
    ``entry`` their store entries, ``meta`` the mode of the first pass, and
    ``priors`` the integer priors of the second pass in the record's
    layout. ``first`` and ``second`` are the decoder outputs of each pass,
    with ``ber`` the decoded information BER of each.
    """

    info: np.ndarray
    stimulus: gen.Stimulus
    entry: dict
    meta: dict
    priors: np.ndarray
    first: ldpc.Decoded
    second: ldpc.Decoded
    ber: tuple
    detector_ber: tuple


def coded_stimulus(codewords, snr_db, name):
    """Information bits ``(c, K)``, their natural bits per vector and the stimulus that carries them.

    The information bits are drawn from the seed of ``<name>/info`` and the
    channels and noise from the seed of ``name``.
    """
    rng = np.random.default_rng(gen.seed_of(f"{name}/info"))
    info = rng.integers(0, 2, size=(codewords, ldpc.K))
    bits = to_vectors(ldpc.encode(info))
    levels = np.zeros((bits.shape[0], gen.NSS_MAX, 2), dtype=np.int64)
    for s in range(NSS):
        levels[:, s, 0], levels[:, s, 1] = cst.map_bits_to_levels(bits[:, s, : 2 * MOD_BITS], MOD_BITS)
    stim = gen.generate(f"iid_64qam_{NSS}ss", len(bits), snr_db=snr_db, seed=gen.seed_of(name), levels=levels)
    return info, bits, stim


def decode_llrs(llr):
    """Decoder output of detector LLRs ``(c * 27, NSS_MAX, 12)`` in the record's units."""
    return ldpc.decode(to_codewords(gen.nats_of(llr, LLR_SCALE)))


def decoder_priors(decoded):
    """The decoder's extrinsic output as integer priors in the record's layout."""
    natural = gen.quantize_priors(to_vectors(decoded.extrinsic), LLR_SCALE, LLR_W)
    return gen.record_priors(natural, NSS, MOD_BITS)


def information_ber(decoded, info):
    """Decoded BER of the information bits."""
    return float(np.mean(decoded.hard[:, : ldpc.K] != info))


def run(codewords, snr_db, name=None):
    """One closed loop over ``codewords`` codewords at an SNR."""
    name = scenario_name(snr_db) if name is None else name
    info, bits, stim = coded_stimulus(codewords, snr_db, name)

    sigma, _, _ = fd.noise_terms(stim.n0_int)
    entry = fq.qr_entry(stim.h_int, NSS, [MOD_BITS - 1] * NSS, sigma)
    n = len(bits)
    meta = fd.uniform_meta(n, NSS, K_BEST, M_ZF, stim.n0_int, llr_scale=LLR_SCALE, clip=CLIP)
    first_llr = fd.detect(meta, entry, entry["qh"], stim.y_int, LLR_W)
    first = decode_llrs(first_llr["llr"])

    priors = decoder_priors(first)
    second_meta = fd.uniform_meta(
        n, NSS, K_BEST, M_ZF, stim.n0_int, llr_scale=LLR_SCALE, clip=CLIP, priors=priors, ext=1
    )
    second_llr = fd.detect(second_meta, entry, entry["qh"], stim.y_int, LLR_W)
    second = decode_llrs(second_llr["llr"])

    used = slice(0, 2 * MOD_BITS)
    detector_ber = tuple(
        float(np.mean(out["hard"][:, :NSS, used] != bits[:, :NSS, used])) for out in (first_llr, second_llr)
    )
    ber = tuple(information_ber(d, info) for d in (first, second))
    return LoopResult(info, stim, entry, meta, priors, first, second, ber, detector_ber)
