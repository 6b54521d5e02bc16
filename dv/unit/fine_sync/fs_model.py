"""Bit-exact expectation of fine sync, written from its section of the microarchitecture specification.

The unit test takes its expected values from the project's reference model and checks them
against this independent reading of the same section.
"""

import math

import numpy as np
import py3gpp

NFFT = 256
SYMBOL_STRIDE = 274
CP = 18
CP_SYMBOLS = 4
SINE_SCALE = 2047
CORDIC_IN_W = 18
CORDIC_ITERS = 20
CORDIC_ANGLE_W = 24
CORDIC_GUARD = 6
CFO_MIN = -(1 << 19)
CFO_MAX = (1 << 19) - 1


def quarter_sine():
    return np.array([math.floor(SINE_SCALE * math.sin(math.pi * i / 512) + 0.5) for i in range(257)],
                    dtype=np.int64)


QUARTER = quarter_sine()


def cos_sin(index):
    """C(k), S(k) for 10-bit table indices (arrays)."""
    index = np.asarray(index, dtype=np.int64) & 1023
    quarter = index >> 8
    r = index & 255
    rising = QUARTER[r]
    falling = QUARTER[256 - r]
    sin = np.select([quarter == 0, quarter == 1, quarter == 2], [rising, falling, -rising], -falling)
    cos = np.select([quarter == 0, quarter == 1, quarter == 2], [falling, -rising, -falling], rising)
    return cos, sin


def align(mant, shift):
    """Shift right with rounding half up; shift 0 leaves the value."""
    mant = np.asarray(mant, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return (mant + half) >> shift


def derotate(u_re, u_im, index, ref, cfo):
    """Rotator: multiply by cos - j sin of (cfo (n - ref)) mod 2^20, round half up at 2^10."""
    psi = (int(cfo) * (np.asarray(index, dtype=np.int64) - ref)) % (1 << 20)
    k = ((psi + 512) >> 10) & 1023
    c, s = cos_sin(k)
    y_re = (u_re * c + u_im * s + 512) >> 10
    y_im = (u_im * c - u_re * s + 512) >> 10
    return y_re, y_im


def block_max_exp(exp, first, lo, hi):
    """Largest exponent over the blocks touched by indices lo..hi."""
    blocks = range(lo >> 8, (hi >> 8) + 1)
    return max(int(exp[max(b << 8, lo) - first]) for b in blocks)


def pss_d(nid2):
    return np.asarray(py3gpp.nrPSS(nid2), dtype=np.int64)


def replica(nid2):
    d = pss_d(nid2)
    n = np.arange(NFFT)
    bins = np.arange(127) - 64
    p = (d[None, :] * np.exp(2j * np.pi * np.outer(n, bins) / NFFT)).sum(axis=1)
    r_re = np.where(p.real < -1e-6, -1, 1)
    r_im = np.where(p.imag < -1e-6, -1, 1)
    return r_re.astype(np.int64), r_im.astype(np.int64)


def split_bias(nid2):
    d = pss_d(nid2)
    n = np.arange(NFFT)
    bins = np.arange(127) - 64
    p = (d[None, :] * np.exp(2j * np.pi * np.outer(n, bins) / NFFT)).sum(axis=1)
    r_re, r_im = replica(nid2)
    t = (r_re - 1j * r_im) * p
    angle = np.angle(t[128:].sum() * np.conj(t[:128].sum()))
    return int(round(angle / (2 * np.pi) * 65536))


def cordic_phase(x, y):
    """ff_cordic in vectoring mode with InW 18: 16-bit phase of (x, y)."""
    data_w = CORDIC_IN_W + 2 + CORDIC_GUARD
    mask = (1 << CORDIC_ANGLE_W) - 1
    atan = [math.floor(math.atan(2.0 ** -i) * (1 << CORDIC_ANGLE_W) / (2 * math.pi) + 0.5)
            for i in range(CORDIC_ITERS)]
    x <<= CORDIC_GUARD
    y <<= CORDIC_GUARD
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << (CORDIC_ANGLE_W - 1)
    for i in range(CORDIC_ITERS):
        xs, ys = x >> i, y >> i
        if y < 0:
            x, y, z = x - ys, y + xs, (z - atan[i]) & mask
        else:
            x, y, z = x + ys, y - xs, (z + atan[i]) & mask
        assert abs(x) < (1 << (data_w - 1)) and abs(y) < (1 << (data_w - 1))
    return (((z + (1 << 7)) & mask) >> 8) & 0xFFFF


def cordic_input(x, y):
    m = (x if x >= 0 else ~x) | (y if y >= 0 else ~y)
    sigma = max(0, m.bit_length() - (CORDIC_IN_W - 1))
    return x >> sigma, y >> sigma


def signed16(v):
    return v - 65536 if v >= 32768 else v


def fine_sync(x_re, x_im, exp, first, cand, thr):
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    exp = np.asarray(exp, dtype=np.int64)
    antennas = x_re.shape[0]
    c = int(cand["coarse_timing"])
    f_c = int(cand["coarse_cfo"])
    h = int(thr["half_range"])
    frac = int(thr["peak_fraction"])
    e_w = block_max_exp(exp, first, int(cand["window_first"]), int(cand["window_last"]))

    def y_at(index):
        index = np.asarray(index, dtype=np.int64)
        pos = index - first
        shift = e_w - exp[pos]
        u_re = align(x_re[:, pos], shift)
        u_im = align(x_im[:, pos], shift)
        return derotate(u_re, u_im, index, c, f_c)

    # timing search
    r_re, r_im = replica(int(cand["nid2"]))
    lags = np.arange(-h, h + 1)
    powers = []
    ks = []
    for d in lags:
        y_re, y_im = y_at(c + d + np.arange(NFFT))
        t_re = r_re * y_re + r_im * y_im
        t_im = r_re * y_im - r_im * y_re
        c1 = (t_re[:, :128].sum(axis=1), t_im[:, :128].sum(axis=1))
        c2 = (t_re[:, 128:].sum(axis=1), t_im[:, 128:].sum(axis=1))
        k = [(v + 8) >> 4 for v in (c1[0], c1[1], c2[0], c2[1])]
        power = int(sum(int((v * v).sum()) for v in k))
        assert power < (1 << 32)
        powers.append(power)
        ks.append(k)
    powers = np.array(powers, dtype=np.int64)
    p_max = int(powers.max())
    i_pk = int(np.argmax(powers))

    # energy
    y_re, y_im = y_at(c + np.arange(NFFT))
    energy = int((y_re * y_re + y_im * y_im).sum())

    # earliest four-lag span at the threshold
    spans = [int(powers[max(0, i - 3):i + 1].sum()) for i in range(len(powers))]
    threshold = min(p_max, max((frac * p_max) >> 8, (5 * energy) >> 6))
    i_f = next(i for i, q in enumerate(spans) if q >= threshold)
    t_f = c - h + i_f

    # quality
    if energy == 0:
        quality = 0
    elif p_max >= energy:
        quality = 65535
    else:
        quality = (p_max << 16) // energy

    # split-half term
    k1r, k1i, k2r, k2i = ks[i_pk]
    zs_re = int((k2r * k1r + k2i * k1i).sum())
    zs_im = int((k2i * k1r - k2r * k1i).sum())

    # CP term
    zcp_re = 0
    zcp_im = 0
    for sym in range(CP_SYMBOLS):
        b = t_f + SYMBOL_STRIDE * sym - CP
        u_re, u_im = y_at(b + np.arange(CP))
        v_re, v_im = y_at(b + NFFT + np.arange(CP))
        zcp_re += int((u_re * v_re + u_im * v_im).sum())
        zcp_im += int((u_re * v_im - u_im * v_re).sum())

    theta_s = signed16(cordic_phase(*cordic_input(zs_re, zs_im)))
    theta_cp = signed16(cordic_phase(*cordic_input(zcp_re, zcp_im)))
    e_s = 2 * signed16((theta_s - split_bias(int(cand["nid2"]))) & 0xFFFF)
    delta = e_s - theta_cp
    kappa = 1 if delta > 32768 else (-1 if delta < -32768 else 0)
    e_cp = theta_cp + 65536 * kappa
    eps = (e_s + 3 * e_cp + 32) >> 6
    cfo = min(CFO_MAX, max(CFO_MIN, f_c + eps))

    return {
        "fine_timing": t_f & 0xFFFFFFFF,
        "cfo": cfo,
        "pss_quality": quality,
        "freq_fail": int(quality < int(thr["quality_min"])),
        "d_peak": i_pk - h,
        "d_fine": i_f - h,
        "e_w": e_w,
        "energy": energy,
        "lag_power": powers,
        "span_power": np.array(spans, dtype=np.int64),
        "z_split": (zs_re, zs_im),
        "z_cp": (zcp_re, zcp_im),
        "theta_split": theta_s,
        "theta_cp": theta_cp,
    }
