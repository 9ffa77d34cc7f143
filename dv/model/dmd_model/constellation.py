# ----------------------------------------------------------------------------
# constellation.py: square QAM levels and Gray labels
# ----------------------------------------------------------------------------
"""Square QAM tables shared by the reference models.

A modulation is named by its bits per real axis ``b`` (QPSK 1 up to
4096-QAM 6, so the register code is ``b - 1``). Each axis carries an odd
integer level ``a`` in ``-(2**b - 1) .. 2**b - 1`` and the unit-energy
complex symbol is ``step(b) * (a_re + 1j * a_im)``.
"""

import numpy as np

B_MIN = 1
B_MAX = 6
NAMES = {1: "qpsk", 2: "16qam", 3: "64qam", 4: "256qam", 5: "1024qam", 6: "4096qam"}


def bits_from_name(name):
    """Bits per axis for a name such as ``"64qam"`` or ``"qpsk"``."""
    for b, text in NAMES.items():
        if text == name.lower():
            return b
    raise ValueError(f"unknown modulation {name!r}")


def levels(b):
    """Odd integer levels of one axis, ascending, as an int64 array."""
    top = (1 << int(b)) - 1
    return np.arange(-top, top + 1, 2, dtype=np.int64)


def max_level(b):
    """Largest level ``2**b - 1`` (vectorized over ``b``)."""
    return (np.left_shift(1, np.asarray(b, dtype=np.int64))) - 1


def step(b):
    """Level spacing ``d = sqrt(3 / (2 * (4**b - 1)))`` for unit symbol energy."""
    b = np.asarray(b, dtype=np.float64)
    return np.sqrt(3.0 / (2.0 * (4.0**b - 1.0)))


def level_index(level, b):
    """Index ``(a + 2**b - 1) / 2`` of a level, 0 for the most negative."""
    level = np.asarray(level, dtype=np.int64)
    return (level + max_level(b)) >> 1


def gray_label(level, b):
    """Binary-reflected Gray label of a level (vectorized over both args)."""
    index = level_index(level, b)
    return index ^ (index >> 1)


def axis_bits(level, b, width=None):
    """Label bits of one axis, MSB first, in a trailing axis of ``width``.

    ``width`` defaults to ``b``. With a per-element ``b`` smaller than
    ``width`` the unused trailing bits are zero.
    """
    b_arr = np.asarray(b, dtype=np.int64)
    if width is None:
        width = int(np.max(b_arr))
    label = gray_label(level, b_arr)[..., None]
    k = np.arange(width, dtype=np.int64)
    shift = b_arr[..., None] - 1 - k
    return np.where(shift >= 0, (label >> np.maximum(shift, 0)) & 1, 0).astype(np.int8)


def stream_bits(a_re, a_im, b):
    """The ``2 * b`` bits of a stream in natural order.

    Bits ``0 .. b-1`` are the Re label MSB first and bits ``b .. 2b-1`` the
    Im label MSB first. ``b`` is a scalar here. Returns an int8 array of
    shape ``a_re.shape + (2 * b,)``.
    """
    b = int(b)
    return np.concatenate([axis_bits(a_re, b, b), axis_bits(a_im, b, b)], axis=-1)


def gray_decode(label):
    """Level index of a Gray label (vectorized)."""
    index = np.asarray(label, dtype=np.int64).copy()
    shift = index >> 1
    while np.any(shift):
        index ^= shift
        shift >>= 1
    return index


def map_bits_to_levels(bits, b):
    """Inverse of ``stream_bits``: natural-order bits to ``(a_re, a_im)``.

    ``bits`` has a trailing axis of ``2 * b`` zeros and ones.
    """
    b = int(b)
    bits = np.asarray(bits, dtype=np.int64)
    if bits.shape[-1] != 2 * b:
        raise ValueError("trailing axis must hold 2*b bits")
    weights = np.left_shift(1, np.arange(b - 1, -1, -1, dtype=np.int64))
    label_re = (bits[..., :b] * weights).sum(axis=-1)
    label_im = (bits[..., b:] * weights).sum(axis=-1)
    top = (1 << b) - 1
    a_re = 2 * gray_decode(label_re) - top
    a_im = 2 * gray_decode(label_im) - top
    return a_re, a_im


def symbols(a_re, a_im, b):
    """Unit-energy complex symbols of level pairs."""
    return step(b) * (np.asarray(a_re) + 1j * np.asarray(a_im))
