"""256-point radix-2^2 FFT engine with block floating point."""

import numpy as np

from .common import as_int, bitlen_array

N = 256
RANKS = 8
EXP_MAX = 63


def twiddle_table():
    angle = 2.0 * np.pi * np.arange(N) / N
    re = np.round(16384.0 * np.cos(angle)).astype(np.int64)
    im = np.round(-16384.0 * np.sin(angle)).astype(np.int64)
    return re, im


TWIDDLE_RE, TWIDDLE_IM = twiddle_table()
BIT_REVERSE = np.array([int(f"{i:08b}"[::-1], 2) for i in range(N)], dtype=np.int64)


def sat16(values):
    return np.clip(values, -32768, 32767)


def round_even(values, shift):
    """R(v, s): shift right by s with rounding half to even, then saturate.

    shift may be an int or an array that broadcasts against values.
    """
    shift = np.asarray(shift, dtype=np.int64)
    quotient = values >> shift
    remainder = values - (quotient << shift)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 1 << 40)
    carry = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return sat16(quotient + carry)


def shift_count(re, im):
    """Frame shift count S from the ones-complement magnitudes of all components."""
    folded = np.concatenate((re, im), axis=-1)
    folded = np.where(folded >= 0, folded, -1 - folded)
    merged = np.bitwise_or.reduce(folded, axis=-1)
    top = bitlen_array(merged) - 1
    return np.maximum(0, top - 5)


def rank_shifts(shift):
    if shift == 9:
        return [2] + [1] * 7
    return [1 if rank > RANKS - shift else 0 for rank in range(1, RANKS + 1)]


def twiddle_multiply(a_re, a_im, w_re, w_im):
    re = (a_re * w_re - a_im * w_im + 8192) >> 14
    im = (a_re * w_im + a_im * w_re + 8192) >> 14
    return sat16(re), sat16(im)


def _transform(re, im, shifts):
    """Frames [F, 256] in place; shifts [F] are the frame shift counts."""
    frames = re.shape[0]
    per_rank = np.array([rank_shifts(int(s)) for s in shifts], dtype=np.int64).reshape(frames, RANKS)
    index = np.arange(N)
    for stage in range(4):
        p = 7 - 2 * stage

        # rank 2t + 1
        s = per_rank[:, 2 * stage].reshape(frames, 1, 1)
        view_re = re.reshape(frames, -1, 2, 1 << p)
        view_im = im.reshape(frames, -1, 2, 1 << p)
        u_re, v_re = view_re[:, :, 0].copy(), view_re[:, :, 1].copy()
        u_im, v_im = view_im[:, :, 0].copy(), view_im[:, :, 1].copy()
        view_re[:, :, 0] = round_even(u_re + v_re, s)
        view_re[:, :, 1] = round_even(u_re - v_re, s)
        view_im[:, :, 0] = round_even(u_im + v_im, s)
        view_im[:, :, 1] = round_even(u_im - v_im, s)

        # rank 2t + 2, -j where bit p is set
        s = per_rank[:, 2 * stage + 1].reshape(frames, 1, 1, 1)
        view_re = re.reshape(frames, -1, 2, 2, 1 << (p - 1))
        view_im = im.reshape(frames, -1, 2, 2, 1 << (p - 1))
        u_re, v_re = view_re[:, :, :, 0].copy(), view_re[:, :, :, 1].copy()
        u_im, v_im = view_im[:, :, :, 0].copy(), view_im[:, :, :, 1].copy()
        rot_re = v_im[:, :, 1].copy()
        rot_im = -v_re[:, :, 1]
        v_re[:, :, 1] = rot_re
        v_im[:, :, 1] = rot_im
        view_re[:, :, :, 0] = round_even(u_re + v_re, s)
        view_re[:, :, :, 1] = round_even(u_re - v_re, s)
        view_im[:, :, :, 0] = round_even(u_im + v_im, s)
        view_im[:, :, :, 1] = round_even(u_im - v_im, s)

        # twiddle
        if stage < 3:
            bit_p = (index >> p) & 1
            bit_q = (index >> (p - 1)) & 1
            e = ((index % (1 << (p - 1))) * (bit_p + 2 * bit_q) * (4 ** stage)) % N
            re[:], im[:] = twiddle_multiply(re, im, TWIDDLE_RE[e], TWIDDLE_IM[e])
    return re, im


def fft(re, im, exp=0, inverse=False):
    """Bit-accurate engine output for one frame or a stack of frames [..., 256].

    Returns (re, im, out_exp, shift), each with the leading shape of the input.
    """
    re = as_int(re)
    im = as_int(im)
    shape = re.shape
    if shape[-1] != N or im.shape != shape:
        raise ValueError("frames of 256 samples expected")
    frames_re = re.reshape(-1, N).copy()
    frames_im = im.reshape(-1, N).copy()
    if inverse:
        frames_re, frames_im = frames_im, frames_re
    shifts = shift_count(frames_re, frames_im)
    a_re, a_im = _transform(frames_re, frames_im, shifts)
    out_re = a_re[:, BIT_REVERSE]
    out_im = a_im[:, BIT_REVERSE]
    if inverse:
        out_re, out_im = out_im, out_re
    exps = np.minimum(EXP_MAX, as_int(exp) + shifts.reshape(shape[:-1]))
    return out_re.reshape(shape), out_im.reshape(shape), exps, shifts.reshape(shape[:-1])


def error_bound(shift):
    """Bound B on the error magnitude of every bin, in output units."""
    shifts = rank_shifts(shift)
    gain = []
    for rank in range(1, RANKS + 1):
        g = 1
        for later in range(rank + 1, RANKS + 1):
            g *= 1 if shifts[later - 1] else 2
        gain.append(g)
    rounding = np.sqrt(2.0) / 2.0
    twiddle = 23300.0 * np.sqrt(2.0) * 0.5 / 16384.0
    bound = sum(rounding * gain[r - 1] for r in range(1, RANKS + 1) if shifts[r - 1])
    bound += sum((rounding + twiddle) * gain[r - 1] for r in (2, 4, 6))
    return bound


def fft_float(x, exp=0, inverse=False):
    """Exact transform of complex values x x 2^exp (no 1/256 on the inverse)."""
    values = np.asarray(x, dtype=complex) * 2.0 ** exp
    if inverse:
        return np.fft.ifft(values, axis=-1) * N
    return np.fft.fft(values, axis=-1)
