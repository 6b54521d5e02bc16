"""SSS detector: antenna-combined products, 336-hypothesis correlation and the ratio unit."""

import numpy as np

from .common import as_int, max_magnitude_bits, round_shift
from .sequences import SSS_X0, SSS_X1

NUM_NID1 = 336
PSS_LEN = 127
WORDS = 128
SSS_WORD = 39
ESTIMATE_WORD = 96
METRIC_MAX = 65535
PRODUCT_WIDTH = 14
RETRY_WIDTH = 13
CANCEL_TAPS = np.array([1, 2, 2, 2, 2, 2, 2, 2, 1], dtype=np.int64)


def recip(i):
    return (2 * (1 << 23) // (2 * i + 257) + 1) // 2


RECIP_TABLE = [recip(i) for i in range(128)]


def ratio(numerator, denominator):
    """Approximately 256 N / D, Q8.8, with the reciprocal table."""
    numerator = int(numerator)
    denominator = int(denominator)
    if numerator == 0:
        return 0
    if denominator == 0:
        denominator = 1
    length_d = denominator.bit_length()
    if length_d >= 8:
        i = (denominator >> (length_d - 8)) - 128
    else:
        i = (denominator << (8 - length_d)) - 128
    length_n = numerator.bit_length()
    if length_n >= 16:
        m = numerator >> (length_n - 16)
    else:
        m = numerator << (16 - length_n)
    product = m * RECIP_TABLE[i]
    e = length_n - length_d - 22
    if e >= 0:
        return METRIC_MAX
    return min(METRIC_MAX, (product + (1 << (-e - 1))) >> -e)


def sss_sequence(nid):
    """d(n) of the SSS as +-1, from the two LFSR sequences."""
    nid1, nid2 = divmod(int(nid), 3)
    m0 = 15 * (nid1 // 112) + 5 * nid2
    m1 = nid1 % 112
    n = np.arange(PSS_LEN)
    return (1 - 2 * SSS_X0[(n + m0) % PSS_LEN]) * (1 - 2 * SSS_X1[(n + m1) % PSS_LEN])


SEQUENCES = [np.array([sss_sequence(3 * nid1 + nid2) for nid1 in range(NUM_NID1)]) for nid2 in range(3)]


def gather(words_re, words_im, word, antennas, count=PSS_LEN):
    """Elements 0 to count - 1 starting at a word of every antenna, as [antenna, count]."""
    words_re = as_int(words_re)
    words_im = as_int(words_im)
    re = np.stack([words_re[WORDS * a + word:WORDS * a + word + 16].reshape(-1)[:count] for a in range(antennas)])
    im = np.stack([words_im[WORDS * a + word:WORDS * a + word + 16].reshape(-1)[:count] for a in range(antennas)])
    return re, im


def products(re_re, re_im, antennas):
    y_re, y_im = gather(re_re, re_im, SSS_WORD, antennas)
    h_re, h_im = gather(re_re, re_im, ESTIMATE_WORD, antennas)
    z_re = (y_re * h_re + y_im * h_im).sum(axis=0)
    z_im = (y_im * h_re - y_re * h_im).sum(axis=0)
    return z_re, z_im


def cancel_sums(x):
    """T(n) on the last axis, with x zero outside the SSS."""
    return np.apply_along_axis(lambda row: np.convolve(row, CANCEL_TAPS, mode="same"), -1, x)


def cancel(v_re, v_im, d):
    """v - d c, with c the rounded local average of d v."""
    d = np.asarray(d, dtype=np.int64)
    v_re = as_int(v_re)
    v_im = as_int(v_im)
    c_re = (cancel_sums(d * v_re) + 8) >> 4
    c_im = (cancel_sums(d * v_im) + 8) >> 4
    return v_re - d * c_re, v_im - d * c_im


def cancel_float(v, d):
    """The cancellation without rounding, on complex values."""
    return v - d * cancel_sums(d * np.asarray(v, dtype=complex)) / 16.0


def sss_cancel(v_re, v_im, nid):
    """cancel(v, d) for int arrays [127] and the SSS d of nid."""
    return cancel(v_re, v_im, sss_sequence(nid))


def correlate(d, q_re, q_im):
    """P of every row of d against the products q, with C narrowed by 5 bits."""
    c_re = (d @ q_re + 16) >> 5
    c_im = (d @ q_im + 16) >> 5
    return c_re**2 + c_im**2


def sss_detect(re_re, re_im, nid2, exclude_nid1, known_nid, thr, antennas):
    """Bit-accurate SSS detection of one candidate."""
    nid2 = int(nid2)
    exclude = -1 if exclude_nid1 is None else int(exclude_nid1)
    tracking = known_nid is not None and int(known_nid) >= 0
    retry = not tracking and exclude >= 0

    z_re, z_im = products(re_re, re_im, antennas)
    width = RETRY_WIDTH if retry else PRODUCT_WIDTH
    shift = max(0, max_magnitude_bits(z_re, z_im) - width)
    q_re = round_shift(z_re, shift)
    q_im = round_shift(z_im, shift)

    # the retry removes the excluded cell's SSS before the correlation
    if retry:
        q_re, q_im = sss_cancel(q_re, q_im, 3 * exclude + nid2)
    energy = int((q_re**2 + q_im**2).sum())

    d = SEQUENCES[nid2]
    power = correlate(d, q_re, q_im)

    allowed = np.ones(NUM_NID1, dtype=bool)
    if exclude >= 0:
        allowed[exclude] = False
    power_out = np.where(allowed, power, 0)

    def metric(h):
        return ratio(int(power[h]) << 10, energy)

    def best(mask):
        candidates = np.flatnonzero(mask)
        if candidates.size == 0:
            return -1
        return int(candidates[np.argmax(power[candidates])])

    thr = int(thr)
    if tracking:
        known_nid = int(known_nid)
        if known_nid % 3 == nid2:
            k = known_nid // 3
            own = metric(k)
            allowed[k] = False
        else:
            own = 0
        second = best(allowed)
        nid = known_nid
        sss_metric = own
    else:
        first = best(allowed)
        own = metric(first)
        nid = 3 * first + nid2
        sss_metric = own
        allowed[first] = False
        second = best(allowed)
    fail = int(sss_metric < thr)
    second_metric = metric(second) if second >= 0 else 0
    second_power = 0
    second_energy = 0

    # second metric of a passing search candidate, on the products with h1 cancelled
    if not tracking and not retry and not fail and second >= 0:
        r_re, r_im = sss_cancel(q_re, q_im, nid)
        second_energy = int((r_re**2 + r_im**2).sum())
        second_power = int(correlate(d[second], r_re, r_im))
        second_metric = ratio(second_power << 10, second_energy)

    return {
        "shift": shift,
        "energy": energy,
        "fail": fail,
        "nid": nid,
        "sss_metric": sss_metric,
        "second_nid1": max(second, 0),
        "second_metric": second_metric,
        "second_valid": int(second >= 0 and second_metric >= thr),
        "second_power": second_power,
        "second_energy": second_energy,
        "power": power_out,
    }


def sss_detect_float(y, h, nid2, exclude_nid1=-1, known_nid=-1):
    """Floating-point SSS detection.

    y: complex SSS REs [antenna, 127] (symbol 2, subcarriers 56 to 182),
    h: complex PSS channel estimate [antenna, 127]. Metrics in Q8.8 units.
    """
    nid2 = int(nid2)
    z = np.sum(np.asarray(y) * np.conj(np.asarray(h)), axis=0)
    retry = known_nid < 0 and exclude_nid1 >= 0
    if retry:
        z = cancel_float(z, sss_sequence(3 * exclude_nid1 + nid2))
    energy = np.sum(np.abs(z) ** 2)
    corr = SEQUENCES[nid2] @ z
    metrics = 256.0 * np.abs(corr) ** 2 / max(energy, 1e-300)
    allowed = np.ones(NUM_NID1, dtype=bool)
    if exclude_nid1 >= 0:
        allowed[exclude_nid1] = False
    if known_nid >= 0:
        k = known_nid // 3
        own = metrics[k] if known_nid % 3 == nid2 else 0.0
        return {"nid": known_nid, "sss_metric": own, "metrics": metrics}
    ranked = np.flatnonzero(allowed)[np.argsort(-metrics[allowed], kind="stable")]
    first, second = int(ranked[0]), int(ranked[1])
    second_metric = metrics[second]
    if not retry:
        r = cancel_float(z, sss_sequence(3 * first + nid2))
        second_metric = 256.0 * np.abs(SEQUENCES[nid2][second] @ r) ** 2 / max(np.sum(np.abs(r) ** 2), 1e-300)
    return {"nid": 3 * first + nid2, "sss_metric": metrics[first], "metrics": metrics,
            "second_nid1": second, "second_metric": second_metric}


# cell timing of a measured candidate
TIMING_LAG_LOW = -67
TIMING_LAG_HIGH = 64
TIMING_SPAN = 4
TIMING_RANGE = 64
TIMING_WIDTH = 11
CP_SAMPLES = 18
TWIDDLES = np.array([(7, 0), (5, 5), (0, 7), (-5, 5), (-7, 0), (-5, -5), (0, -7), (5, -5)], dtype=np.int64)


def sss_measured(exclude_nid1, known_nid, second_valid, fine_lag, half_range):
    """1 for a search candidate, which reports the cell timing of its own SSS once it passes, 0 for tracking."""
    return int(known_nid is None or int(known_nid) < 0)


def fine_lag(fine_timing, coarse_timing):
    """d_f = t_f - c modulo 2^32, read as a signed 32-bit value."""
    lag = (int(fine_timing) - int(coarse_timing)) & 0xFFFF_FFFF
    return lag - (1 << 32) if lag >> 31 else lag


def timing_profile_lags():
    return np.arange(TIMING_LAG_LOW, TIMING_LAG_HIGH + 1)


def sss_timing(re_re, re_im, nid, fraction, antennas):
    """Bit-accurate cell timing of a measured candidate: the first path of its own SSS."""
    y_re, y_im = gather(re_re, re_im, SSS_WORD, antennas)
    shift = max(0, max_magnitude_bits(y_re, y_im) - TIMING_WIDTH)
    y_re = round_shift(y_re, shift)
    y_im = round_shift(y_im, shift)
    energy = int((y_re**2 + y_im**2).sum())

    d = sss_sequence(nid).astype(np.int64)
    u_re = d * y_re
    u_im = d * y_im
    lags = timing_profile_lags()
    n = np.arange(PSS_LEN)
    octant = (((np.outer(lags, n) % 256) + 16) >> 5) % 8
    w_re = TWIDDLES[octant, 0]
    w_im = TWIDDLES[octant, 1]
    power = np.zeros(lags.size, dtype=np.int64)
    for a in range(antennas):
        g_re = (u_re[a] * w_re - u_im[a] * w_im).sum(axis=1)
        g_im = (u_re[a] * w_im + u_im[a] * w_re).sum(axis=1)
        k_re = (g_re + 64) >> 7
        k_im = (g_im + 64) >> 7
        power += k_re**2 + k_im**2

    span = np.convolve(power, np.ones(TIMING_SPAN, dtype=np.int64), mode="valid")
    inner = power[TIMING_SPAN - 1:]
    peak = int(inner.max())
    peak_lag = int(np.argmax(inner)) - TIMING_RANGE
    floor = (3 * energy) >> 7
    threshold = min(peak, max((int(fraction) * peak) >> 8, floor))
    lag = first_path(span, peak_lag, threshold)
    return {"shift": shift, "energy": energy, "floor": floor, "peak": peak, "peak_lag": peak_lag,
            "threshold": threshold, "lag": lag, "power": power, "span": span}


def first_path(span, peak_lag, threshold):
    """Smallest lag from the cyclic prefix ahead of the peak up to the peak whose span reaches the threshold."""
    low = max(-TIMING_RANGE, peak_lag - CP_SAMPLES)
    window = span[low + TIMING_RANGE:peak_lag + TIMING_RANGE + 1]
    return low + int(np.flatnonzero(window >= threshold)[0])


def sss_timing_float(y, nid, fraction):
    """Floating-point cell timing with exact twiddles, on the SSS REs [antenna, 127]."""
    y = np.asarray(y, dtype=complex)
    u = sss_sequence(nid) * y
    lags = timing_profile_lags()
    n = np.arange(PSS_LEN)
    rotation = np.exp(2j * np.pi * np.outer(lags, n) / 256.0)
    power = np.sum(np.abs(u @ rotation.T) ** 2, axis=0)
    span = np.convolve(power, np.ones(TIMING_SPAN), mode="valid")
    inner = power[TIMING_SPAN - 1:]
    peak = float(inner.max())
    peak_lag = int(np.argmax(inner)) - TIMING_RANGE
    # the profile has neither the twiddle gain of 49 nor the narrowing by 2^14, so the floor
    # is scaled by 2^14 / 49 to keep its ratio to the profile
    floor = 3.0 * float(np.sum(np.abs(y) ** 2)) / 128.0 * 16384.0 / 49.0
    threshold = min(peak, max(fraction * peak / 256.0, floor))
    lag = first_path(span, peak_lag, threshold)
    return {"peak": peak, "peak_lag": peak_lag, "threshold": threshold, "lag": lag, "power": power, "span": span}
