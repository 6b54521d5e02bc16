"""CORDIC in rotation and vectoring mode."""

import numpy as np

ITERATIONS = 20
ANGLE_BITS = 24
GUARD = 6
ARCTAN = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
          2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5)
ANGLE_MASK = (1 << ANGLE_BITS) - 1


def _gain(u):
    return ((u >> 1) - (u >> 6) + (u >> 3) - (u >> 9) + (u >> 14) - (u >> 12)
            + (u >> 16) - (u >> 20))


def cordic(x, y, phase=0, vector=False, in_width=18, out_width=None):
    """Bit-accurate CORDIC on scalars or int arrays.

    Returns (out_x, out_y, out_phase): the rotated vector and a residual phase
    in rotation, or the magnitude, a residual and the angle in vectoring.
    """
    if out_width is None:
        out_width = in_width + 1
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    p = np.asarray(phase, dtype=np.int64) & 0xFFFF
    x, y, p = np.broadcast_arrays(x, y, p)
    big_x = x << GUARD
    big_y = y << GUARD

    # pre-rotation
    if vector:
        quarter = np.where(x < 0, 2, 0)
        z = (quarter << (ANGLE_BITS - 2)) & ANGLE_MASK
    else:
        quarter = ((p >> 14) + ((p >> 13) & 1)) & 3
        r = p & 0x3FFF
        r = np.where(r >= 1 << 13, r - (1 << 14), r)
        z = (r << (ANGLE_BITS - 16)) & ANGLE_MASK
    xi = np.select([quarter == 0, quarter == 1, quarter == 2], [big_x, -big_y, -big_x], big_y)
    yi = np.select([quarter == 0, quarter == 1, quarter == 2], [big_y, big_x, -big_y], -big_x)

    # iterations
    for i in range(ITERATIONS):
        if vector:
            d = np.where(yi < 0, 1, -1)
        else:
            signed_z = np.where(z >= 1 << (ANGLE_BITS - 1), z - (1 << ANGLE_BITS), z)
            d = np.where(signed_z >= 0, 1, -1)
        x_next = xi - d * (yi >> i)
        y_next = yi + d * (xi >> i)
        z = (z - d * ARCTAN[i]) & ANGLE_MASK
        xi, yi = x_next, y_next

    # gain, rounding and saturation
    high = (1 << (out_width - 1)) - 1
    out_x = np.clip((_gain(xi) + (1 << (GUARD - 1))) >> GUARD, -high - 1, high)
    out_y = np.clip((_gain(yi) + (1 << (GUARD - 1))) >> GUARD, -high - 1, high)
    out_phase = (((z + (1 << (ANGLE_BITS - 17))) & ANGLE_MASK) >> (ANGLE_BITS - 16)) & 0xFFFF
    if out_x.ndim == 0:
        return int(out_x), int(out_y), int(out_phase)
    return out_x, out_y, out_phase


def vector_phase(x, y, in_width=18):
    """Angle of x + jy in turns x 2^16 (unsigned)."""
    return cordic(x, y, 0, True, in_width)[2]


def rotate(x, y, phase, in_width=18):
    """(x + jy) exp(j 2 pi phase / 2^16) as (re, im)."""
    out_x, out_y, _ = cordic(x, y, phase, False, in_width)
    return out_x, out_y


def cordic_float(x, y, phase=0, vector=False):
    """Exact results of the two modes."""
    z = complex(x, y)
    if vector:
        return abs(z), 0.0, (np.angle(z) / (2 * np.pi) * 65536.0) % 65536.0
    rotated = z * np.exp(2j * np.pi * (int(phase) & 0xFFFF) / 65536.0)
    return rotated.real, rotated.imag, 0.0
