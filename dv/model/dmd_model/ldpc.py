# ----------------------------------------------------------------------------
# ldpc.py: rate-1/2 quasi-cyclic LDPC code and min-sum decoder
# ----------------------------------------------------------------------------
"""The project's rate-1/2 quasi-cyclic LDPC code.

The parity-check matrix is a 12 x 24 base matrix lifted by Z = 27, so a
codeword has N = 648 bits with K = 324 information bits first. Every entry
of the base mask is a cyclic shift of the Z x Z identity. The information
part is (3, 6)-like: column c has entries in rows c, c + 3 and c + 7
(modulo 12), whose differences are all distinct, so no two information
columns meet in two rows. The parity part is a dual diagonal behind one
column of weight three, as in the IEEE 802.11n codes. The shifts of the
information part are drawn from the seed ``SHIFT_SEED_NAME`` and redrawn
until the lifted graph has no 4-cycle.

The decoder is a flooding normalized min-sum decoder with the factor
``NORMALIZATION``, vectorized over codewords. LLRs are log(P(0) / P(1)),
positive favouring 0, as on the detector's ports.
"""

import zlib
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

ROWS = 12
COLUMNS = 24
LIFT = 27
N = COLUMNS * LIFT
K = (COLUMNS - ROWS) * LIFT
INFO_ROW_OFFSETS = (0, 3, 7)
WEIGHT3_ROWS = (0, 5, 11)
WEIGHT3_SHIFTS = (1, 0, 1)
SHIFT_SEED_NAME = "ldpc_r12_z27_shifts"
NORMALIZATION = 0.75
ITERATIONS = 50


# ----------------------------------------------------------------------------
# Code construction
# ----------------------------------------------------------------------------
def seed_of(name):
    return zlib.crc32(name.encode("ascii"))


def base_mask():
    """Base mask ``(ROWS, COLUMNS)`` of 0 and 1."""
    mask = np.zeros((ROWS, COLUMNS), dtype=np.int64)
    info = COLUMNS - ROWS
    for column in range(info):
        for offset in INFO_ROW_OFFSETS:
            mask[(column + offset) % ROWS, column] = 1
    for row in WEIGHT3_ROWS:
        mask[row, info] = 1
    for step in range(1, ROWS):
        mask[step - 1, info + step] = 1
        mask[step, info + step] = 1
    return mask


def has_four_cycle(shifts):
    """True when two rows and two columns close a cycle of length four after lifting."""
    present = shifts >= 0
    for a in range(ROWS):
        for b in range(a + 1, ROWS):
            both = np.nonzero(present[a] & present[b])[0]
            diff = (shifts[a, both] - shifts[b, both]) % LIFT
            if len(np.unique(diff)) < len(diff):
                return True
    return False


@lru_cache(maxsize=None)
def base_matrix():
    """Shift of every base entry, -1 where the block is zero."""
    mask = base_mask()
    info = COLUMNS - ROWS
    rng = np.random.default_rng(seed_of(SHIFT_SEED_NAME))
    while True:
        shifts = np.where(mask > 0, 0, -1)
        shifts[:, :info] = np.where(mask[:, :info] > 0, rng.integers(0, LIFT, (ROWS, info)), -1)
        for row, shift in zip(WEIGHT3_ROWS, WEIGHT3_SHIFTS):
            shifts[row, info] = shift
        if not has_four_cycle(shifts):
            shifts.setflags(write=False)
            return shifts


def parity_check():
    """Lifted parity-check matrix ``(N - K, N)`` of 0 and 1."""
    shifts = base_matrix()
    out = np.zeros((ROWS * LIFT, N), dtype=np.uint8)
    eye = np.eye(LIFT, dtype=np.uint8)
    for row in range(ROWS):
        for column in range(COLUMNS):
            if shifts[row, column] >= 0:
                block = np.roll(eye, int(shifts[row, column]), axis=1)
                out[row * LIFT : (row + 1) * LIFT, column * LIFT : (column + 1) * LIFT] = block
    return out


def _gf2_solve(left, right):
    """``left^-1 right`` over GF(2) for a square invertible ``left``."""
    a = np.concatenate([left, right], axis=1).astype(np.uint8) & 1
    size = left.shape[0]
    for column in range(size):
        pivot = column + np.nonzero(a[column:, column])[0]
        if len(pivot) == 0:
            raise ValueError("the parity part is singular")
        if pivot[0] != column:
            a[[column, pivot[0]]] = a[[pivot[0], column]]
        hits = np.nonzero(a[:, column])[0]
        hits = hits[hits != column]
        a[hits] ^= a[column]
    return a[:, size:]


@dataclass(frozen=True)
class Code:
    """Lifted code with its message layout.

    ``h`` is the parity-check matrix and ``parity`` the generator of the
    parity bits, ``p = parity u``. Messages sit in check-major slots ``(N -
    K, width)``: ``slot_variable`` names the variable of each slot and
    ``slot_used`` marks the real ones, and ``variable_slots`` ``(N,
    degree)`` lists the flat slots of each variable, padded with the index
    one past the last slot.
    """

    h: np.ndarray
    parity: np.ndarray
    slot_variable: np.ndarray
    slot_used: np.ndarray
    variable_slots: np.ndarray


@lru_cache(maxsize=None)
def code():
    """The project's code, built once."""
    h = parity_check()
    parity = _gf2_solve(h[:, K:], h[:, :K])
    checks, variables = np.nonzero(h)
    degree = np.bincount(checks, minlength=h.shape[0])
    width = int(degree.max())
    start = np.concatenate([[0], np.cumsum(degree)[:-1]])
    slot = checks * width + np.arange(len(checks)) - np.repeat(start, degree)
    slot_variable = np.zeros(h.shape[0] * width, dtype=np.int64)
    slot_variable[slot] = variables
    slot_used = np.zeros(h.shape[0] * width, dtype=bool)
    slot_used[slot] = True

    order = np.argsort(variables, kind="stable")
    count = np.bincount(variables, minlength=N)
    first = np.concatenate([[0], np.cumsum(count)[:-1]])
    variable_slots = np.full((N, int(count.max())), h.shape[0] * width, dtype=np.int64)
    rank = np.arange(len(order)) - np.repeat(first, count)
    variable_slots[variables[order], rank] = slot[order]
    shape = (h.shape[0], width)
    return Code(h, parity, slot_variable.reshape(shape), slot_used.reshape(shape), variable_slots)


# ----------------------------------------------------------------------------
# Encoding and decoding
# ----------------------------------------------------------------------------
def encode(info):
    """Codewords ``(n, N)`` of information bits ``(n, K)``, systematic."""
    info = np.asarray(info, dtype=np.int64) & 1
    parity = (info @ code().parity.T.astype(np.int64)) & 1
    return np.concatenate([info, parity], axis=1).astype(np.int8)


def syndrome_ok(bits):
    """True per codeword whose bits ``(n, N)`` satisfy every check."""
    c = code()
    bits = np.asarray(bits).astype(bool)
    checks = np.logical_xor.reduce(np.where(c.slot_used, bits[:, c.slot_variable], False), axis=2)
    return ~np.any(checks, axis=1)


@dataclass
class Decoded:
    """Decoder output: ``posterior`` and ``extrinsic`` LLRs ``(n, N)``, ``hard`` bits and ``iterations``."""

    posterior: np.ndarray
    extrinsic: np.ndarray
    hard: np.ndarray
    iterations: int


def decode(channel, iterations=ITERATIONS, normalization=NORMALIZATION):
    """Normalized min-sum decoding of channel LLRs ``(n, N)``.

    A codeword stops once its hard decisions satisfy every check, or at the
    iteration limit. The extrinsic output is the posterior less the channel
    input.
    """
    c = code()
    channel = np.asarray(channel, dtype=np.float64)
    n = channel.shape[0]
    slots = c.slot_variable.size
    posterior = channel.copy()
    running = np.arange(n)
    to_variable = np.zeros((n,) + c.slot_variable.shape)
    done = 0
    for done in range(1, iterations + 1):
        # variable nodes, the padding slots offering an infinite magnitude
        active = posterior[running]
        incoming = active[:, c.slot_variable] - to_variable[running]
        incoming = np.where(c.slot_used, incoming, np.inf)

        # check nodes: sign parity and the two smallest magnitudes
        magnitude = np.abs(incoming)
        negative = incoming < 0
        parity = np.logical_xor.reduce(negative, axis=2, keepdims=True)
        first = np.argmin(magnitude, axis=2)[..., None]
        two = np.partition(magnitude, 1, axis=2)
        is_first = np.arange(magnitude.shape[2]) == first
        value = normalization * np.where(is_first, two[..., 1:2], two[..., 0:1])
        value = np.where(negative ^ parity, -value, value)
        value = np.where(c.slot_used, value, 0.0)
        to_variable[running] = value

        flat = np.concatenate([value.reshape(len(running), slots), np.zeros((len(running), 1))], axis=1)
        active = channel[running] + np.sum(flat[:, c.variable_slots], axis=2)
        posterior[running] = active
        running = running[~syndrome_ok(active < 0)]
        if len(running) == 0:
            break
    hard = (posterior < 0).astype(np.int8)
    return Decoded(posterior, posterior - channel, hard, done)
