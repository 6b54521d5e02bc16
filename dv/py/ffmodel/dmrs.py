"""DMRS detector: i_SSB hypotheses, phase drift, channel estimate, powers and soft bits."""

import numpy as np

from . import cordic
from .common import as_int, max_magnitude_bits, reduce_to_width, signed
from .sequences import dmrs_bits, dmrs_symbols, sss
from .sss import RECIP_TABLE, cancel, cancel_float, ratio

WORDS = 128
PILOTS = 60
READ_WORDS = np.concatenate((np.arange(0, 30), np.arange(32, 38), np.arange(39, 55),
                             np.arange(56, 62), np.arange(64, 94), np.arange(96, 112)))
SOFT_MAX = 31
SSS_FIRST = 56
PSS_LEN = 127
EDGE_PILOTS = np.concatenate((np.arange(0, 12), np.arange(48, 60)))
BAND_LOW = 57
BAND_HIGH = 181
SQRT2_Q7 = 181
WEIGHT_BAND = 8192
WEIGHT_EDGE = 21845
WEIGHT_OTHER = 32768
SMOOTH_TAPS = (-2, 5, 10, 5, -2)
OWN_SYMBOL3_FIRST = 84
METRIC_MAX = 65535


def dmrs_sequence(nid, issb):
    """c(0) to c(287) of hypothesis i_SSB."""
    return dmrs_bits(nid, issb)


def allowed_hypotheses(ssb_index, lmax):
    if ssb_index is None or int(ssb_index) < 0:
        return list(range(8))
    if int(lmax) == 4:
        return [int(ssb_index) % 4, int(ssb_index) % 4 + 4]
    return [int(ssb_index) % 8]


def pilot_positions(v):
    """(symbol, j, m) of every pilot, in the order symbol 1, 2, 3."""
    rows = [(1, j, j) for j in range(PILOTS)]
    rows += [(2, j, 60 + j) for j in range(12)] + [(2, j, 24 + j) for j in range(48, 60)]
    rows += [(3, j, 84 + j) for j in range(PILOTS)]
    return rows


def edge_sequence_index(j):
    """m of the symbol-2 pilot j (edge pilots only)."""
    j = np.asarray(j)
    return np.where(j < 12, 60 + j, 24 + j)


def band_pilots(v):
    """Pilots whose subcarrier and both neighbours lie in the SSS."""
    k = v + 4 * np.arange(PILOTS)
    return np.flatnonzero((k >= BAND_LOW) & (k <= BAND_HIGH))


def pilot_weights(v):
    """K(j) of every pilot."""
    weights = np.full(PILOTS, WEIGHT_OTHER, dtype=np.int64)
    weights[EDGE_PILOTS] = WEIGHT_EDGE
    weights[band_pilots(v)] = WEIGHT_BAND
    return weights


def data_positions(v):
    """(symbol, subcarrier) of the 432 PBCH data REs in PBCH order."""
    rows = []
    for symbol in (1, 2, 3):
        for k in range(240):
            if k % 4 == v:
                continue
            if symbol == 2 and 48 <= k < 192:
                continue
            rows.append((symbol, k))
    return rows


def normalize(values, sigma):
    values = as_int(values)
    if sigma >= 0:
        return values << sigma
    return (values + (1 << (-sigma - 1))) >> -sigma


def _mul(a_re, a_im, b_re, b_im):
    return a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re


def _mul_conj(a_re, a_im, b_re, b_im):
    """a x conj(b)."""
    return a_re * b_re + a_im * b_im, a_im * b_re - a_re * b_im


def _round(values, shift):
    return (values + (1 << (shift - 1))) >> shift


def _rotate14(re, im, w_re, w_im):
    """(v x w + 2^13) >> 14, I and Q separately."""
    p_re, p_im = _mul(re, im, w_re, w_im)
    return _round(p_re, 14), _round(p_im, 14)


def _grid(re_re, re_im, antennas):
    """Symbols 1 to 3 [antenna, symbol 1..3, 240] and the PSS estimate [antenna, 127]."""
    re_re = as_int(re_re).reshape(-1, WORDS, 8)[:antennas]
    re_im = as_int(re_im).reshape(-1, WORDS, 8)[:antennas]
    y_re = np.stack([re_re[:, 32 * s:32 * s + 30].reshape(antennas, 240) for s in range(3)], axis=1)
    y_im = np.stack([re_im[:, 32 * s:32 * s + 30].reshape(antennas, 240) for s in range(3)], axis=1)
    g_re = re_re[:, 96:112].reshape(antennas, 128)[:, :PSS_LEN]
    g_im = re_im[:, 96:112].reshape(antennas, 128)[:, :PSS_LEN]
    return y_re, y_im, g_re, g_im


def smooth_sums(y):
    """16 times the 5-tap filter output for pilots 2 to 57 and y itself for the others, on the last axis."""
    out = np.array(y, copy=True)
    out[..., 2:PILOTS - 2] = sum(tap * y[..., n:n + PILOTS - 4] for n, tap in enumerate(SMOOTH_TAPS))
    return out


def interpolation_index(v, d_k):
    """Left pilot j, offset δ and the two edge masks of every data subcarrier."""
    j = np.clip((d_k - v) >> 2, 0, PILOTS - 2)
    delta = (d_k - v) & 3
    return j, delta, (d_k < v), (d_k > 236 + v)


def own_sss_test(y_re, y_im, k_band, band, sc_re, sc_im, seq_re, seq_im):
    """M_F of every hypothesis and E_F, from the pilots of symbols 1 and 3 against the SSS cells."""
    f_parts = []
    own_energy = 0
    for symbol, first in ((0, 0), (2, OWN_SYMBOL3_FIRST)):
        v_re, v_im = _mul_conj(y_re[:, symbol, k_band], y_im[:, symbol, k_band], sc_re, sc_im)
        vq_re = _round(v_re.sum(axis=0), 12)
        vq_im = _round(v_im.sum(axis=0), 12)
        own_energy += 2 * int((vq_re**2 + vq_im**2).sum())
        m = first + band
        f_re, f_im = _mul_conj(vq_re, vq_im, seq_re[:, m], seq_im[:, m])
        f_parts.append((f_re.sum(axis=1), f_im.sum(axis=1)))
    u = max(0, max_magnitude_bits(*[part for pair in f_parts for part in pair]) - 16)
    own_power = sum((f_re >> u)**2 + (f_im >> u)**2 for f_re, f_im in f_parts)
    own_metrics = np.array([ratio(int(p) << (2 * u), own_energy) for p in own_power], dtype=np.int64)
    return own_metrics, own_energy


def dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas, exclude_nid1=-1):
    """Bit-accurate DMRS detection, channel estimate, equalization and soft bits of one candidate."""
    nid = int(nid)
    v = nid % 4
    own_sss = exclude_nid1 is not None and int(exclude_nid1) >= 0
    re_re = as_int(re_re)
    re_im = as_int(re_im)

    # normalization
    read = np.concatenate([WORDS * a + READ_WORDS for a in range(antennas)])
    top = max_magnitude_bits(re_re[read], re_im[read])
    sigma = 13 - top
    y_re, y_im, g_re, g_im = _grid(normalize(re_re, sigma), normalize(re_im, sigma), antennas)

    # sequences of every hypothesis, r_i(m) as +-1 pairs
    seq = [dmrs_symbols(nid, i) for i in range(8)]
    seq_re = np.array([s[0] for s in seq])
    seq_im = np.array([s[1] for s in seq])

    # pilots [antenna, pilot] in the order of pilot_positions
    pilots = pilot_positions(v)
    p_symbol = np.array([p[0] for p in pilots])
    p_j = np.array([p[1] for p in pilots])
    p_m = np.array([p[2] for p in pilots])
    p_k = v + 4 * p_j
    py_re = y_re[:, p_symbol - 1, p_k]
    py_im = y_im[:, p_symbol - 1, p_k]

    # pairs of neighbouring pilots within one symbol
    first = np.flatnonzero((p_symbol[:-1] == p_symbol[1:]) & (p_j[1:] == p_j[:-1] + 1))
    second = first + 1
    d_re, d_im = _mul_conj(py_re[:, first], py_im[:, first], py_re[:, second], py_im[:, second])
    dq_re = _round(d_re.sum(axis=0), 12)
    dq_im = _round(d_im.sum(axis=0), 12)
    m1 = p_m[first]
    m2 = p_m[second]
    q_re, q_im = _mul_conj(seq_re[:, m1], seq_im[:, m1], seq_re[:, m2], seq_im[:, m2])
    q_re //= 2
    q_im //= 2
    corr_re, corr_im = _mul_conj(dq_re, dq_im, q_re, q_im)
    corr_re = corr_re.sum(axis=1)
    corr_im = corr_im.sum(axis=1)
    energy_d = int((dq_re**2 + dq_im**2).sum())
    t = max(0, max_magnitude_bits(corr_re, corr_im) - 16)
    power = (corr_re >> t)**2 + (corr_im >> t)**2
    metrics = np.array([ratio(int(p) << (2 * t), energy_d) for p in power], dtype=np.int64)

    # SSS cells of the band pilots, with the excluded cell's SSS removed for an own-SSS candidate
    k_pilot = v + 4 * np.arange(PILOTS)
    d_sss = sss(nid)
    y2_re = y_re[:, 1, SSS_FIRST:SSS_FIRST + PSS_LEN]
    y2_im = y_im[:, 1, SSS_FIRST:SSS_FIRST + PSS_LEN]
    if own_sss:
        excluded = sss(3 * int(exclude_nid1) + nid % 3)
        own_re, own_im = cancel(y2_re, y2_im, excluded)
    else:
        own_re, own_im = y2_re, y2_im
    band = band_pilots(v)
    cells = (k_pilot[band] - SSS_FIRST)[:, None] + np.arange(-1, 2)[None, :]
    sc_re = (d_sss[cells] * own_re[:, cells]).sum(axis=-1)
    sc_im = (d_sss[cells] * own_im[:, cells]).sum(axis=-1)

    # decision
    allowed = allowed_hypotheses(ssb_index, lmax)
    extra = {}
    if own_sss:
        own_metrics, own_energy = own_sss_test(y_re, y_im, k_pilot[band], band, sc_re, sc_im, seq_re, seq_im)
        combined = np.clip(metrics + own_metrics - 256, 0, METRIC_MAX)
        issb = max(allowed, key=lambda i: (int(combined[i]), -i))
        dmrs_metric = int(combined[issb])
        extra = {"own_metrics": own_metrics, "measured_metrics": combined, "own_energy": own_energy}
    else:
        issb = max(allowed, key=lambda i: (int(power[i]), -i))
        dmrs_metric = int(metrics[issb])
    fail = int(dmrs_metric < int(thr))

    # phase drift from the DMRS of symbols 1 and 3
    r1_re, r1_im = seq_re[issb, :PILOTS], seq_im[issb, :PILOTS]
    r3_re, r3_im = seq_re[issb, 84:84 + PILOTS], seq_im[issb, 84:84 + PILOTS]
    y1_re, y1_im = y_re[:, 0, k_pilot], y_im[:, 0, k_pilot]
    y3_re, y3_im = y_re[:, 2, k_pilot], y_im[:, 2, k_pilot]
    t_re, t_im = _mul_conj(y3_re, y3_im, y1_re, y1_im)
    tq_re = _round(t_re.sum(axis=0), 12)
    tq_im = _round(t_im.sum(axis=0), 12)
    s_re, s_im = _mul_conj(r1_re, r1_im, r3_re, r3_im)
    sd_re, sd_im = _mul(tq_re, tq_im, s_re // 2, s_im // 2)

    # phase drift from the SSS and the PSS estimate
    u_re, u_im = _mul_conj(y2_re, y2_im, g_re, g_im)
    uq_re = _round((d_sss * u_re).sum(axis=0), 12)
    uq_im = _round((d_sss * u_im).sum(axis=0), 12)

    s_total_re = int(sd_re.sum()) + int(uq_re.sum())
    s_total_im = int(sd_im.sum()) + int(uq_im.sum())
    in_x, in_y, _ = reduce_to_width(s_total_re, s_total_im, 18)
    phase = signed(cordic.vector_phase(in_x, in_y), 16)
    residual_cfo = (phase * 7654 + (1 << 17)) >> 18
    w_re, w_im = cordic.rotate(1 << 14, 0, (phase >> 1) & 0xFFFF)
    w0_re, w0_im = cordic.rotate(1 << 14, 0, phase & 0xFFFF)

    # DMRS values at the phase of symbol 2
    p1_re, p1_im = _mul_conj(y1_re, y1_im, r1_re, r1_im)
    p3_re, p3_im = _mul_conj(y3_re, y3_im, r3_re, r3_im)
    a_re, a_im = _rotate14(p1_re, p1_im, w_re, w_im)
    b_re, b_im = _rotate14(p3_re, p3_im, w_re, -w_im)
    x_re = a_re + b_re
    x_im = a_im + b_im

    edge_m = edge_sequence_index(EDGE_PILOTS)
    c_re, c_im = _mul_conj(y_re[:, 1, k_pilot[EDGE_PILOTS]], y_im[:, 1, k_pilot[EDGE_PILOTS]],
                           seq_re[issb, edge_m], seq_im[issb, edge_m])
    x_re[:, EDGE_PILOTS] += c_re
    x_im[:, EDGE_PILOTS] += c_im

    # PSS estimate and SSS on the band pilots and their neighbours
    if own_sss:
        # the PSS estimate also holds the stronger cell's channel
        e_re = 2 * sc_re
        e_im = 2 * sc_im
    else:
        gc_re = g_re[:, cells].sum(axis=-1)
        gc_im = g_im[:, cells].sum(axis=-1)
        e_re, e_im = _rotate14(gc_re, gc_im, w0_re, w0_im)
        e_re = e_re + sc_re
        e_im = e_im + sc_im
    x_re[:, band] += (e_re * SQRT2_Q7 + 64) >> 7
    x_im[:, band] += (e_im * SQRT2_Q7 + 64) >> 7

    # average and smoothing
    weights = pilot_weights(v)
    avg_re = _round(x_re * weights, 16)
    avg_im = _round(x_im * weights, 16)
    h_re = smooth_sums(avg_re)
    h_im = smooth_sums(avg_im)
    h_re[:, 2:PILOTS - 2] = np.clip(_round(h_re[:, 2:PILOTS - 2], 4), -32768, 32767)
    h_im[:, 2:PILOTS - 2] = np.clip(_round(h_im[:, 2:PILOTS - 2], 4), -32768, 32767)

    # powers from symbols 1 and 3
    h2_re, h2_im = a_re + b_re, a_im + b_im
    d2_re, d2_im = a_re - b_re, a_im - b_im
    q_s = int((h2_re**2 + h2_im**2).sum())
    q_n = int((d2_re**2 + d2_im**2).sum())
    kappa = max(0, max(q_s, q_n).bit_length() - 32)
    signal_power = max(q_s - q_n, 0) >> (kappa + 1)
    noise_power = q_n >> kappa
    power_exp = kappa - 2 * sigma + 32

    # equalization
    data = data_positions(v)
    d_symbol = np.array([row[0] for row in data])
    d_k = np.array([row[1] for row in data])
    j, delta, low, high = interpolation_index(v, d_k)
    est_re = ((4 - delta) * h_re[:, j] + delta * h_re[:, j + 1] + 2) >> 2
    est_im = ((4 - delta) * h_im[:, j] + delta * h_im[:, j + 1] + 2) >> 2
    est_re = np.where(low, h_re[:, :1], np.where(high, h_re[:, -1:], est_re))
    est_im = np.where(low, h_im[:, :1], np.where(high, h_im[:, -1:], est_im))
    comb_re, comb_im = _mul_conj(y_re[:, d_symbol - 1, d_k], y_im[:, d_symbol - 1, d_k], est_re, est_im)
    xq_re = _round(comb_re.sum(axis=0), 12)
    xq_im = _round(comb_im.sum(axis=0), 12)
    r1 = _rotate14(xq_re, xq_im, w_re, w_im)
    r3 = _rotate14(xq_re, xq_im, w_re, -w_im)
    xr_re = np.select([d_symbol == 1, d_symbol == 3], [r1[0], r3[0]], xq_re)
    xr_im = np.select([d_symbol == 1, d_symbol == 3], [r1[1], r3[1]], xq_im)

    # scaling to soft values
    noise = max(q_n, 1)
    length = noise.bit_length()
    if length >= 8:
        index = (noise >> (length - 8)) - 128
    else:
        index = (noise << (8 - length)) - 128
    tau = length - 8 - antennas
    components = np.stack((xr_re, xr_im), axis=-1).reshape(-1)
    if tau > 22:
        scaled = components >> (tau - 22)
    else:
        scaled = components << (22 - tau)
    scaled = np.clip(scaled, -(1 << 13), 1 << 13)
    soft = np.clip(_round(scaled * RECIP_TABLE[index], 22), -SOFT_MAX, SOFT_MAX)

    return {
        "sigma": sigma,
        "fail": fail,
        "issb": int(issb),
        "dmrs_metric": dmrs_metric,
        "phase": phase,
        "residual_cfo": int(residual_cfo),
        "signal_power": int(signal_power),
        "noise_power": int(noise_power),
        "power_exp": int(power_exp),
        "metrics": metrics,
        "soft": soft.astype(np.int64),
        "h_re": h_re,
        "h_im": h_im,
        "w": (int(w_re), int(w_im)),
        "w0": (int(w0_re), int(w0_im)),
        "q_s": q_s,
        "q_n": q_n,
        **extra,
    }


def dmrs_detect_float(res, h_pss, nid, lmax=8, ssb_index=-1, exclude_nid1=-1):
    """Floating-point DMRS detection, channel estimate and equalization.

    res: complex REs [antenna, symbol 0..3, 240]; h_pss: PSS channel estimate
    [antenna, 127]. Returns i_SSB, the metric (Q8.8 units), the phase drift in
    turns x 2^16, the residual CFO in units of 2^-12 subcarrier, the pilot
    estimate h [antenna, 60], the SINR, the per-RE signal power in RE units and
    the soft values as LLR x 4.27 (unclipped).
    """
    res = np.asarray(res, dtype=complex)
    h_pss = np.asarray(h_pss, dtype=complex)
    antennas = res.shape[0]
    v = int(nid) % 4
    seq = [dmrs_symbols(nid, i) for i in range(8)]
    r = np.array([s[0] + 1j * s[1] for s in seq])

    # hypotheses
    pilots = pilot_positions(v)
    p_symbol = np.array([p[0] for p in pilots])
    p_j = np.array([p[1] for p in pilots])
    p_m = np.array([p[2] for p in pilots])
    py = res[:, p_symbol, v + 4 * p_j]
    first = np.flatnonzero((p_symbol[:-1] == p_symbol[1:]) & (p_j[1:] == p_j[:-1] + 1))
    d = np.sum(py[:, first] * np.conj(py[:, first + 1]), axis=0)
    q = r[:, p_m[first]] * np.conj(r[:, p_m[first + 1]]) / 2.0
    corr = np.sum(d[None, :] * np.conj(q), axis=1)
    metrics = 256.0 * np.abs(corr) ** 2 / max(np.sum(np.abs(d) ** 2), 1e-300)

    # SSS cells of the band pilots
    own_sss = exclude_nid1 >= 0
    k_pilot = v + 4 * np.arange(PILOTS)
    d_sss = sss(nid)
    y2 = res[:, 2, SSS_FIRST:SSS_FIRST + PSS_LEN]
    own = cancel_float(y2, sss(3 * exclude_nid1 + int(nid) % 3)) if own_sss else y2
    band = band_pilots(v)
    cells = (k_pilot[band] - SSS_FIRST)[:, None] + np.arange(-1, 2)[None, :]
    s_cell = (d_sss[cells] * own[:, cells]).sum(axis=-1)

    # decision, with the coherent test of an own-SSS candidate
    allowed = allowed_hypotheses(ssb_index, lmax)
    out = {}
    if own_sss:
        own_power = np.zeros(8)
        own_energy = 0.0
        for symbol, first in ((1, 0), (3, OWN_SYMBOL3_FIRST)):
            coherent = np.sum(res[:, symbol, k_pilot[band]] * np.conj(s_cell), axis=0)
            own_power += np.abs(np.conj(r[:, first + band]) @ coherent) ** 2
            own_energy += 2.0 * np.sum(np.abs(coherent) ** 2)
        own_metrics = 256.0 * own_power / max(own_energy, 1e-300)
        combined = np.maximum(metrics + own_metrics - 256.0, 0.0)
        issb = max(allowed, key=lambda i: (combined[i], -i))
        dmrs_metric = combined[issb]
        out = {"own_metrics": own_metrics, "measured_metrics": combined}
    else:
        issb = max(allowed, key=lambda i: (metrics[i], -i))
        dmrs_metric = metrics[issb]

    # phase drift
    r1 = r[issb, :PILOTS]
    r3 = r[issb, 84:84 + PILOTS]
    s_d = np.sum(np.sum(res[:, 3, k_pilot] * np.conj(res[:, 1, k_pilot]), axis=0) * r1 * np.conj(r3) / 2.0)
    s_p = np.sum(d_sss * np.sum(y2 * np.conj(h_pss), axis=0))
    phase = np.angle(s_d + s_p) / (2 * np.pi)
    residual_cfo = phase * 256.0 / 548.0 * 4096.0
    w = np.exp(1j * np.pi * phase)
    w0 = w * w

    # channel estimate at the phase of symbol 2
    a = res[:, 1, k_pilot] * np.conj(r1) * w
    b = res[:, 3, k_pilot] * np.conj(r3) * np.conj(w)
    x = a + b
    x[:, EDGE_PILOTS] += res[:, 2, k_pilot[EDGE_PILOTS]] * np.conj(r[issb, edge_sequence_index(EDGE_PILOTS)])
    if own_sss:
        e = 2.0 * s_cell
    else:
        e = h_pss[:, cells].sum(axis=-1) * w0 + s_cell
    x[:, band] += e * np.sqrt(2.0)
    counts = np.full(PILOTS, 2.0)
    counts[EDGE_PILOTS] = 3.0
    counts[band] = 8.0
    inner = (np.arange(PILOTS) >= 2) & (np.arange(PILOTS) < PILOTS - 2)
    h = smooth_sums(x / counts) / np.where(inner, 16.0, 1.0)
    q_s = np.sum(np.abs(a + b) ** 2)
    q_n = np.sum(np.abs(a - b) ** 2)
    sinr = max(q_s - q_n, 0.0) / 2.0 / max(q_n, 1e-300)

    # equalization
    data = data_positions(v)
    d_symbol = np.array([row[0] for row in data])
    d_k = np.array([row[1] for row in data])
    j, delta, low, high = interpolation_index(v, d_k)
    est = ((4 - delta) * h[:, j] + delta * h[:, j + 1]) / 4.0
    est = np.where(low, h[:, :1], np.where(high, h[:, -1:], est))
    comb = np.sum(np.conj(est) * res[:, d_symbol, d_k], axis=0)
    comb = comb * np.where(d_symbol == 1, w, np.where(d_symbol == 3, np.conj(w), 1.0))
    scale = 2.0 ** (22 + antennas) / 2.0**12 / max(q_n, 1e-300)
    soft = np.stack((comb.real, comb.imag), axis=-1).reshape(-1) * scale
    return {
        **out,
        "issb": int(issb),
        "dmrs_metric": dmrs_metric,
        "metrics": metrics,
        "phase": phase * 65536.0,
        "residual_cfo": residual_cfo,
        "h": h,
        "sinr": sinr,
        "signal_re_power": max(q_s - q_n, 0.0) / (480.0 * antennas),
        "soft": soft,
    }
