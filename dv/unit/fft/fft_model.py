"""Bit-exact model of the FFT engine arithmetic, written from its specification."""

import numpy as np

N = 256
RANKS = 8
TW_FRAC = 14
LEVEL_TARGET = 10
LEVEL_SHIFT = 5


def twiddle_table():
    e = np.arange(N)
    re = np.round(16384.0 * np.cos(2.0 * np.pi * e / N)).astype(np.int64)
    im = np.round(-16384.0 * np.sin(2.0 * np.pi * e / N)).astype(np.int64)
    return re, im


TW_RE, TW_IM = twiddle_table()


def sat(v, counter):
    hi = v > 32767
    lo = v < -32768
    counter[0] += int(np.count_nonzero(hi) + np.count_nonzero(lo))
    return np.clip(v, -32768, 32767)


def rnd(v, s, counter):
    """Shift right by s with round half to even, then saturate."""
    if s == 0:
        return sat(v, counter)
    q = v >> s
    r = v - (q << s)
    half = 1 << (s - 1)
    up = (r > half) | ((r == half) & ((q & 1) == 1))
    return sat(q + up.astype(np.int64), counter)


def frame_level(re, im):
    comp = np.concatenate([re, im])
    mag = np.where(comp >= 0, comp, -1 - comp)
    m = int(np.bitwise_or.reduce(mag))
    return m.bit_length() - 1


def shift_count(re, im):
    """max(0, L - 5), which a client computes from its own frame."""
    return max(0, frame_level(re, im) - LEVEL_SHIFT)


def frame_scaling(level, in_exp):
    """Left shift and rank shift count of a frame of level L with input exponent e."""
    if level < 0:
        return 0, 0
    if level >= LEVEL_TARGET:
        return 0, level - LEVEL_SHIFT
    if in_exp + level >= LEVEL_SHIFT:
        return LEVEL_TARGET - level, LEVEL_SHIFT
    return in_exp, 0


def rank_shifts(s_total):
    if s_total == 9:
        return [2] + [1] * 7
    return [1 if r > RANKS - s_total else 0 for r in range(1, RANKS + 1)]


def bitrev8(i):
    return int(f"{i:08b}"[::-1], 2)


def fft_model(re, im, inverse, in_exp):
    """Return (out_re, out_im, out_exp, measure, saturations) for one frame.

    measure is max(0, L - 5) of the input frame, not the rank shift count.
    """
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    if inverse:
        re, im = im, re
    level = frame_level(re, im)
    raise_by, s_total = frame_scaling(level, in_exp)
    re = re * (1 << raise_by)
    im = im * (1 << raise_by)
    shifts = rank_shifts(s_total)
    sats = [0]
    idx = np.arange(N)
    for t in range(4):
        p = 7 - 2 * t
        # bf2i
        s = shifts[2 * t]
        lo = idx[(idx >> p) & 1 == 0]
        hi = lo + (1 << p)
        ur, ui, vr, vi = re[lo], im[lo], re[hi], im[hi]
        re[lo], im[lo] = rnd(ur + vr, s, sats), rnd(ui + vi, s, sats)
        re[hi], im[hi] = rnd(ur - vr, s, sats), rnd(ui - vi, s, sats)
        # bf2ii with the trivial -j
        s = shifts[2 * t + 1]
        lo = idx[(idx >> (p - 1)) & 1 == 0]
        hi = lo + (1 << (p - 1))
        ur, ui, vr, vi = re[lo], im[lo], re[hi], im[hi]
        rot = ((lo >> p) & 1) == 1
        vr, vi = np.where(rot, vi, vr), np.where(rot, -vr, vi)
        re[lo], im[lo] = rnd(ur + vr, s, sats), rnd(ui + vi, s, sats)
        re[hi], im[hi] = rnd(ur - vr, s, sats), rnd(ui - vi, s, sats)
        # twiddle
        if t < 3:
            low = idx & ((1 << (p - 1)) - 1)
            mult = ((idx >> p) & 1) + 2 * ((idx >> (p - 1)) & 1)
            e = (low * mult * (4**t)) % N
            wr, wi = TW_RE[e], TW_IM[e]
            half = 1 << (TW_FRAC - 1)
            pr = (re * wr - im * wi + half) >> TW_FRAC
            pi = (re * wi + im * wr + half) >> TW_FRAC
            re, im = sat(pr, sats), sat(pi, sats)
    order = np.array([bitrev8(k) for k in range(N)])
    out_re, out_im = re[order], im[order]
    if inverse:
        out_re, out_im = out_im, out_re
    out_exp = min(63, in_exp + s_total - raise_by)
    return out_re, out_im, out_exp, max(0, level - LEVEL_SHIFT), sats[0]


def error_bound(s_total):
    """Worst-case distance, in output LSBs, from the exact transform scaled by 2^-S."""
    shifts = rank_shifts(s_total)
    tw_err = 0.5 * np.sqrt(2.0) / 16384.0
    mag_bound = 23300.0
    bound = 0.0
    for r in range(1, RANKS + 1):
        gain_after = 1.0
        for q in range(r + 1, RANKS + 1):
            gain_after *= 1.0 if shifts[q - 1] else 2.0
        if shifts[r - 1]:
            bound += 0.5 * np.sqrt(2.0) * gain_after
        if r in (2, 4, 6):
            bound += (0.5 * np.sqrt(2.0) + tw_err * mag_bound) * gain_after
    return bound


def exact(re, im, inverse):
    x = np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64)
    if inverse:
        return np.fft.ifft(x) * N
    return np.fft.fft(x)
