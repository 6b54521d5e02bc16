"""DMRS detector: i_SSB hypotheses, phase drift, channel estimate, powers and soft bits."""

import numpy as np

from . import cordic
from .common import as_int, max_magnitude_bits, reduce_to_width, signed
from .sequences import dmrs_bits, dmrs_symbols, sss
from .sss import RECIP_TABLE, ratio

WORDS = 128
PILOTS = 60
READ_WORDS = np.concatenate((np.arange(0, 30), np.arange(32, 38), np.arange(39, 55),
                             np.arange(56, 62), np.arange(64, 94), np.arange(96, 112)))
SOFT_MAX = 31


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


def _round14(re, im):
    return (re + (1 << 13)) >> 14, (im + (1 << 13)) >> 14


def _grid(re_re, re_im, antennas):
    """Symbols 1 to 3 [antenna, symbol 1..3, 240] and the PSS estimate [antenna, 127]."""
    re_re = as_int(re_re)
    re_im = as_int(re_im)
    y_re = np.zeros((antennas, 3, 240), dtype=np.int64)
    y_im = np.zeros((antennas, 3, 240), dtype=np.int64)
    g_re = np.zeros((antennas, 127), dtype=np.int64)
    g_im = np.zeros((antennas, 127), dtype=np.int64)
    for a in range(antennas):
        base = WORDS * a
        for symbol in range(3):
            words = base + 32 * symbol + np.arange(30)
            y_re[a, symbol] = re_re[words].reshape(-1)
            y_im[a, symbol] = re_im[words].reshape(-1)
        g_re[a] = re_re[base + 96:base + 112].reshape(-1)[:127]
        g_im[a] = re_im[base + 96:base + 112].reshape(-1)[:127]
    return y_re, y_im, g_re, g_im


def dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas):
    """Bit-accurate DMRS detection, equalization and soft bits of one candidate."""
    nid = int(nid)
    v = nid % 4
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
    first = []
    for position in range(len(pilots) - 1):
        if p_symbol[position] == p_symbol[position + 1] and p_j[position + 1] == p_j[position] + 1:
            first.append(position)
    first = np.array(first)
    second = first + 1
    d_re = (py_re[:, first] * py_re[:, second] + py_im[:, first] * py_im[:, second]).sum(axis=0)
    d_im = (py_im[:, first] * py_re[:, second] - py_re[:, first] * py_im[:, second]).sum(axis=0)
    dq_re = (d_re + (1 << 11)) >> 12
    dq_im = (d_im + (1 << 11)) >> 12
    m1 = p_m[first]
    m2 = p_m[second]
    # q_i = r(m) conj(r(m')) / 2
    q_re = (seq_re[:, m1] * seq_re[:, m2] + seq_im[:, m1] * seq_im[:, m2]) // 2
    q_im = (seq_im[:, m1] * seq_re[:, m2] - seq_re[:, m1] * seq_im[:, m2]) // 2
    # Corr_i = sum D_q conj(q_i)
    corr_re = (dq_re * q_re + dq_im * q_im).sum(axis=1)
    corr_im = (dq_im * q_re - dq_re * q_im).sum(axis=1)
    energy_d = int((dq_re**2 + dq_im**2).sum())
    width = max_magnitude_bits(corr_re, corr_im)
    t = max(0, width - 16)
    k_re = corr_re >> t
    k_im = corr_im >> t
    power = k_re**2 + k_im**2
    metrics = np.array([ratio(int(p) << (2 * t), energy_d) for p in power], dtype=np.int64)

    # decision
    allowed = allowed_hypotheses(ssb_index, lmax)
    issb = max(allowed, key=lambda i: (int(power[i]), -i))
    dmrs_metric = int(metrics[issb])
    fail = int(dmrs_metric < int(thr))

    # phase drift from the DMRS of symbols 1 and 3
    r1_re = seq_re[issb, :PILOTS]
    r1_im = seq_im[issb, :PILOTS]
    r3_re = seq_re[issb, 84:84 + PILOTS]
    r3_im = seq_im[issb, 84:84 + PILOTS]
    k_pilot = v + 4 * np.arange(PILOTS)
    t_re = (y_re[:, 2, k_pilot] * y_re[:, 0, k_pilot] + y_im[:, 2, k_pilot] * y_im[:, 0, k_pilot]).sum(axis=0)
    t_im = (y_im[:, 2, k_pilot] * y_re[:, 0, k_pilot] - y_re[:, 2, k_pilot] * y_im[:, 0, k_pilot]).sum(axis=0)
    tq_re = (t_re + (1 << 11)) >> 12
    tq_im = (t_im + (1 << 11)) >> 12
    # r(j) conj(r(84 + j)) / 2
    s_re = (r1_re * r3_re + r1_im * r3_im) // 2
    s_im = (r1_im * r3_re - r1_re * r3_im) // 2
    sd_re = int((tq_re * s_re - tq_im * s_im).sum())
    sd_im = int((tq_re * s_im + tq_im * s_re).sum())

    # phase drift from the SSS and the PSS estimate
    d_sss = sss(nid)
    n_sss = 56 + np.arange(127)
    y2_re = y_re[:, 1, n_sss]
    y2_im = y_im[:, 1, n_sss]
    u_re = (d_sss * (y2_re * g_re + y2_im * g_im)).sum(axis=0)
    u_im = (d_sss * (y2_im * g_re - y2_re * g_im)).sum(axis=0)
    uq_re = (u_re + (1 << 11)) >> 12
    uq_im = (u_im + (1 << 11)) >> 12
    sp_re = int(uq_re.sum())
    sp_im = int(uq_im.sum())

    s_total_re = sd_re + sp_re
    s_total_im = sd_im + sp_im
    in_x, in_y, _ = reduce_to_width(s_total_re, s_total_im, 18)
    phase = signed(cordic.vector_phase(in_x, in_y), 16)
    residual_cfo = (phase * 7654 + (1 << 17)) >> 18
    w_re, w_im = cordic.rotate(1 << 14, 0, (phase >> 1) & 0xFFFF)

    # channel estimate at the phase of symbol 2
    p1_re = y_re[:, 0, k_pilot] * r1_re + y_im[:, 0, k_pilot] * r1_im
    p1_im = y_im[:, 0, k_pilot] * r1_re - y_re[:, 0, k_pilot] * r1_im
    p3_re = y_re[:, 2, k_pilot] * r3_re + y_im[:, 2, k_pilot] * r3_im
    p3_im = y_im[:, 2, k_pilot] * r3_re - y_re[:, 2, k_pilot] * r3_im
    a_re, a_im = _round14(p1_re * w_re - p1_im * w_im, p1_re * w_im + p1_im * w_re)
    b_re, b_im = _round14(p3_re * w_re + p3_im * w_im, p3_im * w_re - p3_re * w_im)
    h2_re, h2_im = a_re + b_re, a_im + b_im
    d2_re, d2_im = a_re - b_re, a_im - b_im
    h_re = np.clip((h2_re + 1) >> 1, -32768, 32767)
    h_im = np.clip((h2_im + 1) >> 1, -32768, 32767)
    q_s = int((h2_re**2 + h2_im**2).sum())
    q_n = int((d2_re**2 + d2_im**2).sum())
    kappa = max(0, max(q_s, q_n).bit_length() - 32)
    signal_power = max(q_s - q_n, 0) >> (kappa + 1)
    noise_power = q_n >> kappa
    power_exp = kappa - 2 * sigma + 32

    # equalization and soft values
    data = data_positions(v)
    d_symbol = np.array([row[0] for row in data])
    d_k = np.array([row[1] for row in data])
    low = d_k < v
    high = d_k > 236 + v
    j = np.clip((d_k - v) >> 2, 0, PILOTS - 2)
    delta = (d_k - v) & 3
    est_re = ((4 - delta) * h_re[:, j] + delta * h_re[:, j + 1] + 2) >> 2
    est_im = ((4 - delta) * h_im[:, j] + delta * h_im[:, j + 1] + 2) >> 2
    est_re = np.where(low, h_re[:, :1], np.where(high, h_re[:, -1:], est_re))
    est_im = np.where(low, h_im[:, :1], np.where(high, h_im[:, -1:], est_im))
    yd_re = y_re[:, d_symbol - 1, d_k]
    yd_im = y_im[:, d_symbol - 1, d_k]
    x_re = (est_re * yd_re + est_im * yd_im).sum(axis=0)
    x_im = (est_re * yd_im - est_im * yd_re).sum(axis=0)
    xq_re = (x_re + (1 << 11)) >> 12
    xq_im = (x_im + (1 << 11)) >> 12
    r1 = _round14(xq_re * w_re - xq_im * w_im, xq_re * w_im + xq_im * w_re)
    r3 = _round14(xq_re * w_re + xq_im * w_im, xq_im * w_re - xq_re * w_im)
    xr_re = np.select([d_symbol == 1, d_symbol == 3], [r1[0], r3[0]], xq_re)
    xr_im = np.select([d_symbol == 1, d_symbol == 3], [r1[1], r3[1]], xq_im)

    noise = max(q_n, 1)
    length = noise.bit_length()
    if length >= 8:
        index = (noise >> (length - 8)) - 128
    else:
        index = (noise << (8 - length)) - 128
    reciprocal = RECIP_TABLE[index]
    tau = length - 8 - antennas
    components = np.stack((xr_re, xr_im), axis=-1).reshape(-1)
    if tau > 22:
        scaled = components >> (tau - 22)
    else:
        scaled = components << (22 - tau)
    scaled = np.clip(scaled, -(1 << 13), 1 << 13)
    soft = np.clip((scaled * reciprocal + (1 << 21)) >> 22, -SOFT_MAX, SOFT_MAX)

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
        "w": (int(w_re), int(w_im)),
        "q_s": q_s,
        "q_n": q_n,
    }


def dmrs_detect_float(res, h_pss, nid, lmax=8, ssb_index=-1):
    """Floating-point DMRS detection and equalization.

    res: complex REs [antenna, symbol 0..3, 240]; h_pss: PSS channel estimate
    [antenna, 127]. Returns i_SSB, the metric (Q8.8 units), the residual CFO in
    units of 2^-12 subcarrier, the SINR, the per-RE signal power in RE units and
    the soft values as LLR x 4.27 (unclipped).
    """
    res = np.asarray(res, dtype=complex)
    antennas = res.shape[0]
    v = int(nid) % 4
    seq = [dmrs_symbols(nid, i) for i in range(8)]
    r = np.array([s[0] + 1j * s[1] for s in seq])
    pilots = pilot_positions(v)
    p_symbol = np.array([p[0] for p in pilots])
    p_j = np.array([p[1] for p in pilots])
    p_m = np.array([p[2] for p in pilots])
    py = res[:, p_symbol, v + 4 * p_j]
    first = np.array([i for i in range(len(pilots) - 1)
                      if p_symbol[i] == p_symbol[i + 1] and p_j[i + 1] == p_j[i] + 1])
    d = np.sum(py[:, first] * np.conj(py[:, first + 1]), axis=0)
    q = r[:, p_m[first]] * np.conj(r[:, p_m[first + 1]]) / 2.0
    corr = np.sum(d[None, :] * np.conj(q), axis=1)
    metrics = 256.0 * np.abs(corr) ** 2 / max(np.sum(np.abs(d) ** 2), 1e-300)
    allowed = allowed_hypotheses(ssb_index, lmax)
    issb = max(allowed, key=lambda i: (metrics[i], -i))

    k_pilot = v + 4 * np.arange(PILOTS)
    r1 = r[issb, :PILOTS]
    r3 = r[issb, 84:84 + PILOTS]
    s_d = np.sum(np.sum(res[:, 3, k_pilot] * np.conj(res[:, 1, k_pilot]), axis=0) * r1 * np.conj(r3) / 2.0)
    s_p = np.sum(sss(nid) * np.sum(res[:, 2, 56:183] * np.conj(h_pss), axis=0))
    phase = np.angle(s_d + s_p) / (2 * np.pi)
    residual_cfo = phase * 256.0 / 548.0 * 4096.0
    w = np.exp(1j * np.pi * phase)
    a = res[:, 1, k_pilot] * np.conj(r1) * w
    b = res[:, 3, k_pilot] * np.conj(r3) * np.conj(w)
    h = (a + b) / 2.0
    q_s = np.sum(np.abs(a + b) ** 2)
    q_n = np.sum(np.abs(a - b) ** 2)
    sinr = max(q_s - q_n, 0.0) / 2.0 / max(q_n, 1e-300)

    data = data_positions(v)
    d_symbol = np.array([row[0] for row in data])
    d_k = np.array([row[1] for row in data])
    j = np.clip((d_k - v) >> 2, 0, PILOTS - 2)
    delta = (d_k - v) & 3
    est = ((4 - delta) * h[:, j] + delta * h[:, j + 1]) / 4.0
    est = np.where(d_k < v, h[:, :1], np.where(d_k > 236 + v, h[:, -1:], est))
    x = np.sum(np.conj(est) * res[:, d_symbol, d_k], axis=0)
    x = x * np.where(d_symbol == 1, w, np.where(d_symbol == 3, np.conj(w), 1.0))
    scale = 2.0 ** (22 + antennas) / 2.0**12 / max(q_n, 1e-300)
    soft = np.stack((x.real, x.imag), axis=-1).reshape(-1) * scale
    return {
        "issb": int(issb),
        "dmrs_metric": metrics[issb],
        "metrics": metrics,
        "residual_cfo": residual_cfo,
        "sinr": sinr,
        "signal_re_power": max(q_s - q_n, 0.0) / (480.0 * antennas),
        "soft": soft,
    }
