"""Fine sync: exponent alignment, coarse derotation, timing search, quality and CFO."""

import numpy as np

from . import cordic
from .common import as_int, reduce_to_width, signed
from .sequences import pss

CP = 18
SYMBOL = 274
SSB_LAST = 1077
HALF = 128
CFO_BITS = 20
SPAN_LAGS = 4
ENERGY_FLOOR = 4

# split-half bias of the sign replica, turns x 2^16
SPLIT_BIAS = (1325, 545, -1627)


def rotator_table():
    i = np.arange(257)
    return np.round(2047.0 * np.sin(np.pi * i / 512.0)).astype(np.int64)


ROTATOR_TABLE = rotator_table()


def rotator_cos_sin(k):
    """C(k) and S(k) of the 1,024-entry rotator table."""
    k = as_int(k) & 1023
    quadrant = k >> 8
    r = k & 255
    a = ROTATOR_TABLE[r]
    b = ROTATOR_TABLE[256 - r]
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [a, b, -a], -b)
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [b, -a, -b], a)
    return c, s


def align(x_re, x_im, exps, target):
    """Shift every sample right to the exponent target, rounding half up."""
    shift = target - as_int(exps)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return (as_int(x_re) + half) >> shift, (as_int(x_im) + half) >> shift


def derotate(u_re, u_im, index, cfo, reference):
    """y = (u x (C(k) - jS(k)) + 2^9) >> 10 with the phase zero at the reference index."""
    psi = (int(cfo) * (as_int(index) - int(reference))) & 0xF_FFFF
    k = ((psi + (1 << 9)) >> 10) & 1023
    c, s = rotator_cos_sin(k)
    y_re = (u_re * c + u_im * s + (1 << 9)) >> 10
    y_im = (u_im * c - u_re * s + (1 << 9)) >> 10
    return y_re, y_im


def replica(nid2):
    """Sign replica r(n) of the time-domain PSS as (re, im) of +-1, and p(n)."""
    n = np.arange(256)
    j = np.arange(127)
    p = np.exp(2j * np.pi * np.outer(n, j - 64) / 256.0) @ pss(nid2).astype(float)
    r_re = np.where(p.real < -1e-6, -1, 1).astype(np.int64)
    r_im = np.where(p.imag < -1e-6, -1, 1).astype(np.int64)
    return r_re, r_im, p


REPLICAS = [replica(nid2)[:2] for nid2 in range(3)]


def split_bias(nid2):
    """B(N_ID2) computed from the replica, turns x 2^16 rounded to nearest."""
    r_re, r_im, p = replica(nid2)
    r = r_re + 1j * r_im
    s1 = np.sum(np.conj(r[:HALF]) * p[:HALF])
    s2 = np.sum(np.conj(r[HALF:]) * p[HALF:])
    return int(np.round(np.angle(s2 * np.conj(s1)) / (2 * np.pi) * 65536.0))


def span_sums(power):
    """Q(d) = P(d - 3) + P(d - 2) + P(d - 1) + P(d) for the lags from -H, with power from lag -H - 3."""
    count = power.size - (SPAN_LAGS - 1)
    return sum(power[i:i + count] for i in range(SPAN_LAGS))


def window(coarse, half_range):
    return coarse - CP - half_range, coarse + SSB_LAST + half_range


def _sat_cfo(value):
    high = (1 << (CFO_BITS - 1)) - 1
    return max(-high - 1, min(high, value))


def aligned_window(x_re, x_im, exps, first, coarse, half_range, cfo):
    """Aligned and derotated samples of the window; returns (y_re, y_im, e_w, window start)."""
    x_re = as_int(x_re)
    x_im = as_int(x_im)
    exps = as_int(exps)
    begin, end = window(coarse, half_range)
    low = (begin - first)
    high = (end - first) + 1
    block_low = (begin >> 8) << 8
    block_high = ((end >> 8) + 1) << 8
    probe = exps[max(block_low - first, 0):min(block_high - first, exps.size)]
    e_w = int(probe.max())
    index = np.arange(begin, end + 1)
    u_re, u_im = align(x_re[:, low:high], x_im[:, low:high], exps[low:high], e_w)
    y_re, y_im = derotate(u_re, u_im, index, cfo, coarse)
    return y_re, y_im, e_w, begin


def fine_sync(x_re, x_im, exp, first, cand, thr):
    """Bit-accurate fine sync of one candidate."""
    coarse = int(cand["coarse_timing"])
    coarse_cfo = int(cand["coarse_cfo"])
    nid2 = int(cand["nid2"])
    half_range = int(thr["half_range"])
    fraction = int(thr["peak_fraction"])
    quality_min = int(thr["quality_min"])
    y_re, y_im, e_w, begin = aligned_window(x_re, x_im, exp, first, coarse, half_range, coarse_cfo)

    def at(n):
        return n - begin

    # timing search, three lags ahead of -H for the first spans
    r_re, r_im = REPLICAS[nid2]
    lags = np.arange(-half_range - SPAN_LAGS + 1, half_range + 1)
    rows = at(coarse) + lags[:, None] + np.arange(256)[None, :]
    seg_re = y_re[:, rows]
    seg_im = y_im[:, rows]
    prod_re = r_re * seg_re + r_im * seg_im
    prod_im = r_re * seg_im - r_im * seg_re
    c1_re = prod_re[..., :HALF].sum(axis=-1)
    c1_im = prod_im[..., :HALF].sum(axis=-1)
    c2_re = prod_re[..., HALF:].sum(axis=-1)
    c2_im = prod_im[..., HALF:].sum(axis=-1)
    k1_re, k1_im = (c1_re + 8) >> 4, (c1_im + 8) >> 4
    k2_re, k2_im = (c2_re + 8) >> 4, (c2_im + 8) >> 4
    power = (k1_re**2 + k1_im**2 + k2_re**2 + k2_im**2).sum(axis=0)
    ahead = SPAN_LAGS - 1
    p_max = int(power[ahead:].max())
    peak = ahead + int(np.argmax(power[ahead:]))
    d_peak = int(lags[peak])

    # energy
    span = slice(at(coarse), at(coarse) + 256)
    energy = int((y_re[:, span] ** 2 + y_im[:, span] ** 2).sum())

    # earliest lag whose four-lag span reaches the threshold
    span_power = span_sums(power)
    threshold = min(p_max, max((fraction * p_max) >> 8, energy >> ENERGY_FLOOR))
    fine = int(np.flatnonzero(span_power >= threshold)[0])
    d_fine = fine - half_range
    t_f = coarse + d_fine

    # quality
    if energy == 0:
        quality = 0
    elif p_max >= energy:
        quality = 65535
    else:
        quality = (65536 * p_max) // energy
    freq_fail = int(quality < quality_min)

    # split-half term
    zs_re = int((k2_re[:, peak] * k1_re[:, peak] + k2_im[:, peak] * k1_im[:, peak]).sum())
    zs_im = int((k2_im[:, peak] * k1_re[:, peak] - k2_re[:, peak] * k1_im[:, peak]).sum())

    # cyclic-prefix term at the peak lag
    t_pk = coarse + d_peak
    zcp_re = 0
    zcp_im = 0
    for symbol in range(4):
        b = at(t_pk + SYMBOL * symbol - CP)
        head_re, head_im = y_re[:, b:b + CP], y_im[:, b:b + CP]
        tail_re, tail_im = y_re[:, b + 256:b + 256 + CP], y_im[:, b + 256:b + 256 + CP]
        zcp_re += int((head_re * tail_re + head_im * tail_im).sum())
        zcp_im += int((head_re * tail_im - head_im * tail_re).sum())

    # angles and combination
    theta_split = signed(cordic.vector_phase(*reduce_to_width(zs_re, zs_im, 18)[:2]), 16)
    theta_cp = signed(cordic.vector_phase(*reduce_to_width(zcp_re, zcp_im, 18)[:2]), 16)
    est_split = 2 * signed(theta_split - SPLIT_BIAS[nid2], 16)
    if est_split - theta_cp > 32768:
        kappa = 1
    elif est_split - theta_cp < -32768:
        kappa = -1
    else:
        kappa = 0
    est_cp = theta_cp + 65536 * kappa
    epsilon = (est_split + 3 * est_cp + 32) >> 6
    cfo = _sat_cfo(coarse_cfo + epsilon)

    return {
        "fine_timing": t_f,
        "cfo": cfo,
        "pss_quality": quality,
        "freq_fail": freq_fail,
        "d_peak": d_peak,
        "d_fine": d_fine,
        "e_w": e_w,
        "energy": energy,
        "lag_power": power,
        "span_power": span_power,
        "z_split": (zs_re, zs_im),
        "z_cp": (zcp_re, zcp_im),
        "theta_split": theta_split,
        "theta_cp": theta_cp,
    }


def fine_sync_float(x, first, cand, thr):
    """Floating-point fine sync on complex ingress-scale samples [ant][samples]."""
    coarse = int(cand["coarse_timing"])
    coarse_cfo = float(cand["coarse_cfo"])
    nid2 = int(cand["nid2"])
    half_range = int(thr["half_range"])
    fraction = int(thr["peak_fraction"]) / 256.0
    x = np.asarray(x, dtype=complex)
    begin, end = window(coarse, half_range)
    index = np.arange(begin, end + 1)
    y = x[:, begin - first:end - first + 1] * np.exp(-2j * np.pi * coarse_cfo * (index - coarse) / 2.0**20)

    def at(n):
        return n - begin

    r_re, r_im = REPLICAS[nid2]
    r = r_re + 1j * r_im
    lags = np.arange(-half_range - SPAN_LAGS + 1, half_range + 1)
    rows = at(coarse) + lags[:, None] + np.arange(256)[None, :]
    prod = np.conj(r) * y[:, rows]
    c1 = prod[..., :HALF].sum(axis=-1)
    c2 = prod[..., HALF:].sum(axis=-1)
    power = (np.abs(c1) ** 2 + np.abs(c2) ** 2).sum(axis=0)
    ahead = SPAN_LAGS - 1
    p_max = power[ahead:].max()
    peak = ahead + int(np.argmax(power[ahead:]))
    energy = float((np.abs(y[:, at(coarse):at(coarse) + 256]) ** 2).sum())

    # the energy floor in the units of these powers, which lack the 1/256 of K
    span_power = span_sums(power)
    threshold = min(p_max, max(fraction * p_max, 256.0 * energy / 2**ENERGY_FLOOR))
    fine = int(np.flatnonzero(span_power >= threshold)[0])
    t_f = coarse + fine - half_range
    quality = 0.0 if energy == 0 else min(65535.0, 65536.0 * p_max / energy / 256.0)
    z_split = np.sum(c2[:, peak] * np.conj(c1[:, peak]))
    t_pk = coarse + peak - ahead - half_range
    z_cp = 0j
    for symbol in range(4):
        b = at(t_pk + SYMBOL * symbol - CP)
        z_cp += np.sum(np.conj(y[:, b:b + CP]) * y[:, b + 256:b + 256 + CP])
    theta_split = np.angle(z_split) / (2 * np.pi) - SPLIT_BIAS[nid2] / 65536.0
    theta_split = (theta_split + 0.5) % 1.0 - 0.5
    est_split = 2.0 * theta_split
    theta_cp = np.angle(z_cp) / (2 * np.pi)
    est_cp = theta_cp + np.round(est_split - theta_cp)
    epsilon = (est_split + 3.0 * est_cp) / 4.0 * 4096.0
    return {
        "fine_timing": t_f,
        "cfo": coarse_cfo + epsilon,
        "pss_quality": quality,
        "freq_fail": int(quality < int(thr["quality_min"])),
        "lag_power": power,
        "span_power": span_power,
        "energy": energy,
    }
