"""Integer helpers shared by the unit models."""

import numpy as np


def as_int(values):
    return np.asarray(values, dtype=np.int64)


def round_shift(values, shift):
    """(v + 2^(s-1)) >> s, rounding half up; no change for s = 0."""
    values = as_int(values)
    if shift <= 0:
        return values
    return (values + (1 << (shift - 1))) >> shift


def bitlen(value):
    """Bits of an unsigned value, 0 for 0 (Python int)."""
    return int(value).bit_length()


def bitlen_array(values):
    """Bit length of every element of an array of non-negative int64."""
    values = as_int(values)
    out = np.zeros(values.shape, dtype=np.int64)
    work = values.copy()
    for step in (32, 16, 8, 4, 2, 1):
        big = work >= (1 << step)
        out += np.where(big, step, 0)
        work = np.where(big, work >> step, work)
    return out + (work > 0)


def max_magnitude_bits(*arrays):
    best = 0
    for values in arrays:
        values = as_int(values)
        if values.size:
            folded = np.where(values >= 0, values, -values - 1)
            best = max(best, bitlen(int(folded.max())))
    return best


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def reduce_to_width(x, y, bits):
    """(x >> s, y >> s) with the smallest s >= 0 that puts both in [-2^(bits-1), 2^(bits-1))."""
    x = int(x)
    y = int(y)
    shift = 0
    limit = 1 << (bits - 1)
    while not (-limit <= (x >> shift) < limit and -limit <= (y >> shift) < limit):
        shift += 1
    return x >> shift, y >> shift, shift
