"""256-point radix-2^2 FFT engine with block floating point."""

import numpy as np

from .common import as_int, bitlen_array

N = 256
RANKS = 8
EXP_MAX = 63
NORM_LEVEL = 10
NORM_SHIFT = 5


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
    if np.ndim(shift) == 0 or np.all(shift == np.ravel(shift)[0]):
        return _round_even_uniform(values, int(np.ravel(shift)[0]))
    shift = np.asarray(shift, dtype=np.int64)
    quotient = values >> shift
    remainder = values - (quotient << shift)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 1 << 40)
    carry = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return sat16(quotient + carry)


def _round_even_uniform(values, shift):
    if shift == 0:
        return sat16(values)
    quotient = values >> shift
    remainder = values & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    quotient += (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return sat16(quotient)


def frame_level(re, im):
    """L, the highest set bit of the ones-complement magnitudes of a frame, -1 for a zero frame."""
    folded = np.concatenate((re, im), axis=-1)
    folded = np.where(folded >= 0, folded, -1 - folded)
    merged = np.bitwise_or.reduce(folded, axis=-1)
    return bitlen_array(merged) - 1


def shift_count(re, im):
    """max(0, L - 5), the shift count that a client derives from its own frame."""
    return np.maximum(0, frame_level(re, im) - 5)


def scaling(re, im, exp):
    """Left shift N and right-shift count S of each frame from its level and input exponent."""
    level = frame_level(re, im)
    exp = np.broadcast_to(as_int(exp), level.shape)
    small = (level >= 0) & (level < NORM_LEVEL)
    raised = small & (exp + level >= NORM_SHIFT)
    norm = np.where(raised, NORM_LEVEL - level, np.where(small, exp, 0))
    shift = np.where(raised, NORM_SHIFT, np.where(level >= NORM_LEVEL, level - NORM_SHIFT, 0))
    return norm, shift


def rank_shifts(shift):
    if shift == 9:
        return [2] + [1] * 7
    return [1 if rank > RANKS - shift else 0 for rank in range(1, RANKS + 1)]


def twiddle_multiply(a_re, a_im, w_re, w_im):
    re = (a_re * w_re - a_im * w_im + 8192) >> 14
    im = (a_re * w_im + a_im * w_re + 8192) >> 14
    return sat16(re), sat16(im)


def _twiddle_index(stage):
    index = np.arange(N)
    p = 7 - 2 * stage
    bit_p = (index >> p) & 1
    bit_q = (index >> (p - 1)) & 1
    return ((index % (1 << (p - 1))) * (bit_p + 2 * bit_q) * (4 ** stage)) % N


TWIDDLE_INDEX = [_twiddle_index(stage) for stage in range(3)]
RANK_TABLE = np.array([rank_shifts(shift) for shift in range(10)], dtype=np.int64)


def _transform(re, im, shifts):
    """Frames [F, 256]; shifts [F] are the frame shift counts. I and Q run as one array."""
    frames = re.shape[0]
    per_rank = RANK_TABLE[shifts]
    a = np.stack((re, im))
    for stage in range(4):
        p = 7 - 2 * stage

        # rank 2t + 1
        s = per_rank[:, 2 * stage].reshape(1, frames, 1, 1)
        view = a.reshape(2, frames, -1, 2, 1 << p)
        u = view[:, :, :, 0]
        v = view[:, :, :, 1]
        total = u + v
        difference = u - v
        view[:, :, :, 0] = round_even(total, s)
        view[:, :, :, 1] = round_even(difference, s)

        # rank 2t + 2, -j where bit p is set
        s = per_rank[:, 2 * stage + 1].reshape(1, frames, 1, 1, 1)
        view = a.reshape(2, frames, -1, 2, 2, 1 << (p - 1))
        u = view[:, :, :, :, 0]
        v = view[:, :, :, :, 1].copy()
        rotated = v[:, :, :, 1].copy()
        v[0, :, :, 1] = rotated[1]
        v[1, :, :, 1] = -rotated[0]
        total = u + v
        difference = u - v
        view[:, :, :, :, 0] = round_even(total, s)
        view[:, :, :, :, 1] = round_even(difference, s)

        # twiddle
        if stage < 3:
            e = TWIDDLE_INDEX[stage]
            a[0], a[1] = twiddle_multiply(a[0], a[1], TWIDDLE_RE[e], TWIDDLE_IM[e])
    return a[0], a[1]


def fft(re, im, exp=0, inverse=False):
    """Bit-accurate engine output for one frame or a stack of frames [..., 256].

    Returns (re, im, out_exp, shift), each with the leading shape of the input,
    where shift is the right-shift count S of the ranks. A frame raised by N
    before rank 1 leaves with out_exp = min(63, exp + S - N).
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
    exps = np.broadcast_to(as_int(exp), shape[:-1]).reshape(-1)
    norms, shifts = scaling(frames_re, frames_im, exps)
    frames_re <<= norms[:, None]
    frames_im <<= norms[:, None]
    a_re, a_im = _transform(frames_re, frames_im, shifts)
    out_re = a_re[:, BIT_REVERSE]
    out_im = a_im[:, BIT_REVERSE]
    if inverse:
        out_re, out_im = out_im, out_re
    out_exps = np.minimum(EXP_MAX, exps + shifts - norms)
    lead = shape[:-1]
    return out_re.reshape(shape), out_im.reshape(shape), out_exps.reshape(lead), shifts.reshape(lead)


def normalization(re, im, exp=0, inverse=False):
    """The left shift N that fft() applies to each frame before rank 1."""
    re = as_int(re)
    im = as_int(im)
    if inverse:
        re, im = im, re
    return scaling(re, im, np.broadcast_to(as_int(exp), re.shape[:-1]))[0]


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
