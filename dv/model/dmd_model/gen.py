# ----------------------------------------------------------------------------
# gen.py: seeded channel and vector stimulus scenarios
# ----------------------------------------------------------------------------
"""Named, seeded stimulus for the detector tests.

SNR is defined as ``SNR_dB = 10 * log10(1 / N0)`` with CN(0, 1) channel
entries and unit average energy symbols on every stream, so ``N0`` is the
noise variance per complex receive sample (``n ~ CN(0, N0)``).

A scenario name reads ``<channel>_<modulation>_<nss>ss[_<nrx>rx][_<snr>db]``,
for example ``iid_64qam_4ss``, ``corr0p7_16qam_3ss_20db`` or
``rank1_64qam_4ss_8rx``. Without an antenna field the channel has four
receive antennas, the count of the first release. The channel part
is ``iid``, ``corr<rho>`` (Kronecker exponential correlation, ``p`` for the
decimal point), ``rank<r>`` (rank ``r`` by construction) or ``nearsing``
(one singular value 1e-3 of the smallest other one). The seed is the CRC-32
of the name, so a name always yields the same stimulus.

A priori LLRs come in three kinds: consistent Gaussian priors at a set
mutual information, random priors over the whole LLR range, and the
decoder's output in a closed loop of detection and decoding (``loop``).
Priors are in nats until ``quantize_priors`` brings them to the record's
LLR units.
"""

import re
import zlib
from dataclasses import dataclass

import numpy as np
from scipy.optimize import brentq

from . import constellation as cst
from .floatref import BITS_MAX, N_RX, NRX_MAX, NSS_MAX, levels_to_bits

FRAC_BITS = 12
WORD_BITS = 16
N0_FRAC_BITS = 2 * FRAC_BITS
NEAR_SINGULAR_RATIO = 1e-3

# default SNR per modulation when the name gives none
DEFAULT_SNR_DB = {1: 12.0, 2: 18.0, 3: 24.0, 4: 30.0, 5: 36.0, 6: 42.0}

NAME_PATTERN = re.compile(
    r"^(?P<channel>iid|corr(?P<rho>\d+(?:p\d+)?)|rank(?P<rank>\d)|nearsing)"
    r"_(?P<mod>qpsk|\d+qam)_(?P<nss>\d)ss(?:_(?P<nrx>\d)rx)?(?:_(?P<snr>m?\d+(?:p\d+)?)db)?$"
)


# ----------------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------------
def complex_normal(rng, shape, variance=1.0):
    """CN(0, variance) samples."""
    scale = np.sqrt(variance / 2.0)
    return scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def iid_channel(rng, n, nrx=N_RX):
    """I.i.d. Rayleigh channels ``(n, nrx, NSS_MAX)`` with CN(0, 1) entries."""
    return complex_normal(rng, (n, nrx, NSS_MAX))


def exponential_correlation(size, rho):
    """Correlation matrix with entries ``rho ** |i - j|``."""
    index = np.arange(size)
    return float(rho) ** np.abs(index[:, None] - index[None, :])


def _psd_sqrt(matrix):
    values, vectors = np.linalg.eigh(matrix)
    return (vectors * np.sqrt(np.clip(values, 0.0, None))) @ vectors.T


def correlated_channel(rng, n, rho, nrx=N_RX):
    """Kronecker channels ``R_rx^1/2 H_w R_tx^1/2`` with exponential ``rho``.

    Both ends use the same ``rho``. Entries stay CN(0, 1) on average.
    """
    rx = _psd_sqrt(exponential_correlation(nrx, rho))
    tx = _psd_sqrt(exponential_correlation(NSS_MAX, rho))
    return rx @ iid_channel(rng, n, nrx) @ tx


def rank_deficient_channel(rng, n, nss, rank, nrx=N_RX):
    """Channels whose active ``nrx x nss`` part has rank ``rank`` exactly.

    The active part is ``A B / sqrt(rank)`` with ``A`` nrx x rank and ``B``
    rank x nss, both CN(0, 1). Inactive columns are i.i.d.
    """
    if not 1 <= rank < nss:
        raise ValueError("rank must lie in 1..nss-1")
    h = iid_channel(rng, n, nrx)
    left = complex_normal(rng, (n, nrx, rank))
    right = complex_normal(rng, (n, rank, nss))
    h[:, :, :nss] = left @ right / np.sqrt(rank)
    return h


def near_singular_channel(rng, n, nss, ratio=NEAR_SINGULAR_RATIO, nrx=N_RX):
    """Channels whose active part has one singular value ``ratio`` of the rest.

    An i.i.d. draw is decomposed and its smallest singular value is set to
    ``ratio`` times the smallest of the others.
    """
    if nss < 2:
        raise ValueError("a near-singular channel needs at least two streams")
    h = iid_channel(rng, n, nrx)
    u, s, vh = np.linalg.svd(h[:, :, :nss], full_matrices=False)
    s = s.copy()
    s[:, -1] = ratio * s[:, -2]
    h[:, :, :nss] = (u * s[:, None, :]) @ vh
    return h


# ----------------------------------------------------------------------------
# Symbols and noise
# ----------------------------------------------------------------------------
def random_levels(rng, n, nss, mod_bits):
    """Uniform random levels ``(n, NSS_MAX, 2)``, zero on inactive streams."""
    bits = np.broadcast_to(np.asarray(mod_bits, dtype=np.int64), (nss,))
    out = np.zeros((n, NSS_MAX, 2), dtype=np.int64)
    for s in range(nss):
        count = 1 << int(bits[s])
        out[:, s, :] = 2 * rng.integers(0, count, size=(n, 2)) - (count - 1)
    return out


def symbols_of(levels, nss, mod_bits):
    """Unit-energy symbols ``(n, NSS_MAX)`` of a level array."""
    bits = np.broadcast_to(np.asarray(mod_bits, dtype=np.int64), (nss,))
    x = np.zeros(levels.shape[:2], dtype=np.complex128)
    for s in range(nss):
        x[:, s] = cst.symbols(levels[:, s, 0], levels[:, s, 1], bits[s])
    return x


def n0_of_snr(snr_db):
    """Noise variance for an SNR in dB."""
    return 10.0 ** (-float(snr_db) / 10.0)


# ----------------------------------------------------------------------------
# Fixed-point conversion
# ----------------------------------------------------------------------------
def _round_half_up(values):
    return np.floor(values + 0.5)


def quantize(z, frac_bits=FRAC_BITS, width=WORD_BITS):
    """Complex values to saturated integers ``z.shape + (2,)`` (Re, Im).

    Each part is ``round(part * 2**frac_bits)`` (half up) clipped to signed
    ``width`` bits.
    """
    z = np.asarray(z, dtype=np.complex128)
    limit = 1 << (width - 1)
    parts = np.stack([z.real, z.imag], axis=-1) * float(1 << frac_bits)
    return np.clip(_round_half_up(parts), -limit, limit - 1).astype(np.int64)


def quantize_n0(n0):
    """Noise variance in y LSB squared, ``round(N0 * 2**24)``."""
    return _round_half_up(np.asarray(n0, dtype=np.float64) * float(1 << N0_FRAC_BITS)).astype(np.int64)


def dequantize(values, frac_bits=FRAC_BITS):
    """Inverse of ``quantize`` without the rounding and saturation."""
    values = np.asarray(values, dtype=np.float64)
    return (values[..., 0] + 1j * values[..., 1]) / float(1 << frac_bits)


# ----------------------------------------------------------------------------
# Beats of NRX_MAX lanes
# ----------------------------------------------------------------------------
LANE_FILLS = ("zero", "random")


def fill_lanes(values, nrx_max=NRX_MAX, fill="zero", rng=None):
    """Integer samples ``(..., nrx, 2)`` widened to ``(..., nrx_max, 2)``.

    Lanes at or above ``nrx`` hold zero, or uniform s16 values drawn from
    ``rng`` when ``fill`` is ``"random"``.
    """
    values = np.asarray(values, dtype=np.int64)
    nrx = values.shape[-2]
    if not 1 <= nrx <= nrx_max:
        raise ValueError(f"{nrx} lanes do not fit in {nrx_max}")
    shape = values.shape[:-2] + (nrx_max - nrx, 2)
    if fill == "zero":
        extra = np.zeros(shape, dtype=np.int64)
    elif fill == "random":
        if rng is None:
            raise ValueError("a random fill needs a generator")
        extra = rng.integers(-(1 << (WORD_BITS - 1)), 1 << (WORD_BITS - 1), size=shape)
    else:
        raise ValueError(f"fill must be one of {LANE_FILLS}")
    return np.concatenate([values, extra], axis=-2)


def fill_channel(h_int, nrx_max=NRX_MAX, fill="zero", rng=None):
    """Integer channels ``(n, nrx, P, 2)`` widened to ``(n, nrx_max, P, 2)`` as ``fill_lanes`` does."""
    return np.swapaxes(fill_lanes(np.swapaxes(np.asarray(h_int), 1, 2), nrx_max, fill, rng), 1, 2)


def pack_lanes(samples):
    """One beat of samples ``(lanes, 2)``: lane r in bits 32r+31:32r, Re low."""
    word = 0
    for r, (re, im) in enumerate(np.asarray(samples, dtype=np.int64).tolist()):
        word |= (re & 0xFFFF) << (32 * r) | (im & 0xFFFF) << (32 * r + 16)
    return word


def channel_beats(h_int, nrx_max=NRX_MAX, fill="zero", rng=None):
    """Channel beats ``[tone][column]`` of ``h_int`` ``(n, nrx, P, 2)``.

    A beat is one column of H over ``nrx_max`` lanes, filled as
    ``fill_lanes`` does at and above ``nrx``.
    """
    wide = fill_channel(h_int, nrx_max, fill, rng)
    return [[pack_lanes(wide[tone, :, column]) for column in range(wide.shape[2])] for tone in range(len(wide))]


def vector_beats(y_int, nrx_max=NRX_MAX, fill="zero", rng=None):
    """Vector beats of ``y_int`` ``(n, nrx, 2)`` over ``nrx_max`` lanes."""
    return [pack_lanes(y) for y in fill_lanes(y_int, nrx_max, fill, rng)]


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Scenario:
    """Parsed scenario name."""

    name: str
    channel: str
    nss: int
    mod_bits: int
    snr_db: float
    rho: float = 0.0
    rank: int = 0
    nrx: int = N_RX


@dataclass
class Stimulus:
    """Stimulus of one scenario.

    Float fields: ``h`` ``(n, nrx, NSS_MAX)``, ``y`` ``(n, nrx)``, ``x``
    ``(n, NSS_MAX)``, ``n0``. Transmitted ``levels`` ``(n, NSS_MAX, 2)`` and
    natural-order ``bits`` ``(n, NSS_MAX, BITS_MAX)``. Integer fields:
    ``h_int`` ``(n, nrx, NSS_MAX, 2)``, ``y_int`` ``(n, nrx, 2)`` and ``n0_int``.
    """

    scenario: Scenario
    seed: int
    h: np.ndarray
    y: np.ndarray
    x: np.ndarray
    n0: float
    levels: np.ndarray
    bits: np.ndarray
    h_int: np.ndarray
    y_int: np.ndarray
    n0_int: int


def seed_of(name):
    """Seed of a scenario name (CRC-32 of its text)."""
    return zlib.crc32(name.encode("ascii"))


def _number(text):
    return float(text.replace("m", "-").replace("p", "."))


def parse(name):
    """Parse a scenario name into a ``Scenario``."""
    match = NAME_PATTERN.match(name)
    if match is None:
        raise ValueError(f"bad scenario name {name!r}")
    mod_bits = cst.bits_from_name(match["mod"])
    nss = int(match["nss"])
    if not 1 <= nss <= NSS_MAX:
        raise ValueError("streams must be 1..4")
    snr = _number(match["snr"]) if match["snr"] else DEFAULT_SNR_DB[mod_bits]
    channel = match["channel"]
    rho = _number(match["rho"]) if match["rho"] else 0.0
    rank = int(match["rank"]) if match["rank"] else 0
    nrx = int(match["nrx"]) if match["nrx"] else N_RX
    if not 1 <= nrx <= NRX_MAX:
        raise ValueError(f"receive antennas must be 1..{NRX_MAX}")
    kind = "corr" if channel.startswith("corr") else "rank" if channel.startswith("rank") else channel
    return Scenario(name, kind, nss, mod_bits, snr, rho, rank, nrx)


def make_channel(rng, scenario, n):
    """Channel batch of a parsed scenario."""
    nrx = scenario.nrx
    if scenario.channel == "iid":
        return iid_channel(rng, n, nrx)
    if scenario.channel == "corr":
        return correlated_channel(rng, n, scenario.rho, nrx)
    if scenario.channel == "rank":
        return rank_deficient_channel(rng, n, scenario.nss, scenario.rank, nrx)
    if scenario.channel == "nearsing":
        return near_singular_channel(rng, n, scenario.nss, nrx=nrx)
    raise ValueError(f"unknown channel kind {scenario.channel!r}")


def generate(name, n, snr_db=None, seed=None, levels=None):
    """Stimulus of ``n`` vectors for a scenario name.

    ``snr_db`` overrides the SNR of the name. ``seed`` defaults to the
    CRC-32 of the name. ``levels`` ``(n, NSS_MAX, 2)`` replaces the random
    levels, for coded bits.
    """
    scenario = parse(name)
    if snr_db is not None:
        scenario = Scenario(**{**scenario.__dict__, "snr_db": float(snr_db)})
    seed = seed_of(name) if seed is None else int(seed)
    rng = np.random.default_rng(seed)

    h = make_channel(rng, scenario, n)
    if levels is None:
        levels = random_levels(rng, n, scenario.nss, scenario.mod_bits)
    levels = np.asarray(levels, dtype=np.int64)
    x = symbols_of(levels, scenario.nss, scenario.mod_bits)
    n0 = n0_of_snr(scenario.snr_db)
    y = np.einsum("nrs,ns->nr", h, x) + complex_normal(rng, (n, scenario.nrx), n0)

    pos_bits = np.zeros((n, NSS_MAX), dtype=np.int64)
    pos_bits[:, : scenario.nss] = scenario.mod_bits
    bits = levels_to_bits(levels, pos_bits)
    assert bits.shape[-1] == BITS_MAX
    return Stimulus(
        scenario=scenario,
        seed=seed,
        h=h,
        y=y,
        x=x,
        n0=n0,
        levels=levels,
        bits=bits,
        h_int=quantize(h),
        y_int=quantize(y),
        n0_int=int(quantize_n0(n0)),
    )


# ----------------------------------------------------------------------------
# A priori LLRs
# ----------------------------------------------------------------------------
HERMITE_ORDER = 96
SIGMA_MAX = 60.0
_HERMITE = np.polynomial.hermite_e.hermegauss(HERMITE_ORDER)


def j_function(sigma):
    """Mutual information of a consistent Gaussian LLR of standard deviation ``sigma``.

    The LLR of a bit sent as +1 is N(sigma^2 / 2, sigma^2), and
    J = 1 - E[log2(1 + exp(-L))], taken by Gauss-Hermite quadrature.
    """
    nodes, weights = _HERMITE
    sigma = float(sigma)
    llr = sigma * sigma / 2.0 + sigma * nodes
    return 1.0 - float(np.sum(weights * np.logaddexp(0.0, -llr))) / (np.sqrt(2.0 * np.pi) * np.log(2.0))


def mean_of_information(information):
    """Mean mu of consistent Gaussian priors (variance 2 mu) with mutual information ``information``."""
    information = float(information)
    if not 0.0 <= information < 1.0:
        raise ValueError("the mutual information must lie in [0, 1)")
    if information == 0.0:
        return 0.0
    sigma = brentq(lambda s: j_function(s) - information, 1e-9, SIGMA_MAX, xtol=1e-12)
    return sigma * sigma / 2.0


def used_bits(nss, mod_bits):
    """Mask ``(NSS_MAX, BITS_MAX)`` of the natural bits that a mode carries."""
    bits = np.broadcast_to(np.asarray(mod_bits, dtype=np.int64), (nss,))
    mask = np.zeros((NSS_MAX, BITS_MAX), dtype=bool)
    for s in range(nss):
        mask[s, : 2 * int(bits[s])] = True
    return mask


def gaussian_priors(rng, bits, information, mask=None):
    """Consistent Gaussian a priori LLRs in nats for natural-order ``bits``.

    ``L = mu x + n`` with x = +1 for bit 0 and -1 for bit 1 (a positive LLR
    favours 0) and n ~ N(0, 2 mu), mu from ``mean_of_information``. Bits
    outside ``mask`` get 0.
    """
    bits = np.asarray(bits)
    mu = mean_of_information(information)
    sign = 1.0 - 2.0 * bits
    llr = mu * sign + np.sqrt(2.0 * mu) * rng.standard_normal(bits.shape)
    return llr if mask is None else np.where(mask, llr, 0.0)


def quantize_priors(llr, llr_scale=16, llr_w=8):
    """Priors in nats to integers in the record's LLR units.

    One LLR LSB is 16 / LLR_SCALE nats. The value is rounded to the nearest
    integer, a half away from zero, and saturated to +-(2^(LLR_W-1) - 1).
    """
    scaled = np.asarray(llr, dtype=np.float64) * (int(llr_scale) / 16.0)
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    limit = (1 << (llr_w - 1)) - 1
    return np.clip(rounded, -limit, limit).astype(np.int64)


def nats_of(values, llr_scale=16):
    """Integer LLRs in the record's units back to nats."""
    return np.asarray(values, dtype=np.float64) * (16.0 / int(llr_scale))


def record_priors(natural, nss, mod_bits, label_map=None, label_inv=None):
    """Natural-order priors ``(n, NSS_MAX, BITS_MAX)`` in the record's layout and polarity.

    Output bit k of stream s takes natural bit MAP(k), negated where INV(k)
    is set. Output bits whose MAP(k) is 2B or more and streams at or above
    ``nss`` are 0.
    """
    natural = np.asarray(natural, dtype=np.int64)
    label_map = np.arange(BITS_MAX) if label_map is None else np.asarray(label_map, dtype=np.int64)
    label_inv = np.zeros(BITS_MAX, dtype=np.int64) if label_inv is None else np.asarray(label_inv, dtype=np.int64)
    bits = np.broadcast_to(np.asarray(mod_bits, dtype=np.int64), (nss,))
    out = np.zeros_like(natural)
    for s in range(nss):
        for k in range(BITS_MAX):
            source = int(label_map[k])
            if source < 2 * int(bits[s]):
                value = natural[:, s, source]
                out[:, s, k] = -value if label_inv[k] else value
    return out


def random_priors(rng, n, llr_w=8, nss_max=NSS_MAX, extreme=0.125):
    """Random integer priors ``(n, nss_max, BITS_MAX)`` over the whole signed range.

    Each field is uniform, and with probability ``extreme`` each it is set
    to the largest magnitude of either sign or to -2^(LLR_W-1). The first
    vector holds all three.
    """
    low = -(1 << (llr_w - 1))
    top = (1 << (llr_w - 1)) - 1
    out = rng.integers(low, top + 1, size=(n, nss_max, BITS_MAX))
    pick = rng.random(out.shape)
    out = np.where(pick < extreme, top, out)
    out = np.where((pick >= extreme) & (pick < 2 * extreme), -top, out)
    out = np.where((pick >= 2 * extreme) & (pick < 3 * extreme), low, out)
    if n:
        out[0, 0, :3] = (top, -top, low)
    return out.astype(np.int64)


def decoder_priors(codewords, snr_db, name=None):
    """Stimulus and the decoder's priors of the second pass of a closed loop.

    Runs the closed loop of ``loop.run`` and returns ``(stimulus, priors)``
    with the integer priors ``(n, NSS_MAX, BITS_MAX)`` in the record's
    layout that the second detection pass takes.
    """
    from . import loop

    result = loop.run(codewords, snr_db, name=name)
    return result.stimulus, result.priors
