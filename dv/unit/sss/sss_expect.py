"""Expected results of the SSS detector, written from its section of the specification."""

import numpy as np

NUM_NID1 = 336
PAIR_SHIFT = 5


def bitlen(value):
    return int(value).bit_length()


def mb(value):
    value = int(value)
    return bitlen(value) if value >= 0 else bitlen(-value - 1)


def recip_table():
    return [(2 * 2**23 + (2 * i + 257)) // (2 * (2 * i + 257)) for i in range(128)]


RECIP = recip_table()


def recip_index(den):
    den = max(int(den), 1)
    length = bitlen(den)
    if length >= 8:
        top = den >> (length - 8)
    else:
        top = den << (8 - length)
    return top - 128, length


def ratio(num, den):
    num = int(num)
    if num == 0:
        return 0
    index, den_len = recip_index(den)
    num_len = bitlen(num)
    mant = num >> (num_len - 16) if num_len >= 16 else num << (16 - num_len)
    prod = mant * RECIP[index]
    e = num_len - den_len - 22
    if e >= 0:
        return 65535
    return min(65535, (prod + (1 << (-e - 1))) >> -e)


def m_sequence(taps):
    x = [1, 0, 0, 0, 0, 0, 0]
    for i in range(127 - 7):
        x.append((x[i + taps] + x[i]) % 2)
    return np.array(x)


X0 = m_sequence(4)
X1 = m_sequence(1)


def sss_sequence(nid):
    nid1, nid2 = nid // 3, nid % 3
    m0 = 15 * (nid1 // 112) + 5 * nid2
    m1 = nid1 % 112
    n = np.arange(127)
    return (1 - 2 * X0[(n + m0) % 127]) * (1 - 2 * X1[(n + m1) % 127])


def products(re_re, re_im, antennas):
    """z(n) exact, n = 0..126."""
    z_re = np.zeros(127, dtype=object)
    z_im = np.zeros(127, dtype=object)
    for a in range(antennas):
        for n in range(127):
            w_y = 128 * a + 39 + n // 8
            w_h = 128 * a + 96 + n // 8
            yr, yi = int(re_re[w_y][n % 8]), int(re_im[w_y][n % 8])
            hr, hi = int(re_re[w_h][n % 8]), int(re_im[w_h][n % 8])
            z_re[n] += yr * hr + yi * hi
            z_im[n] += yi * hr - yr * hi
    return z_re, z_im


def narrow(value, shift):
    if shift == 0:
        return int(value)
    return (int(value) + (1 << (shift - 1))) >> shift


def sss_detect(re_re, re_im, nid2, exclude_nid1, known_nid, thr, antennas):
    z_re, z_im = products(re_re, re_im, antennas)
    top = max(max(mb(v) for v in z_re), max(mb(v) for v in z_im))
    shift = max(0, top - 14)
    q_re = [narrow(v, shift) for v in z_re]
    q_im = [narrow(v, shift) for v in z_im]
    energy = sum(a * a + b * b for a, b in zip(q_re, q_im))
    q_re_arr = np.array(q_re, dtype=np.int64)
    q_im_arr = np.array(q_im, dtype=np.int64)
    power = [0] * NUM_NID1
    known_power = 0
    ranked = []
    for h in range(NUM_NID1):
        d = sss_sequence(3 * h + nid2).astype(np.int64)
        c_re = int(np.dot(d, q_re_arr))
        c_im = int(np.dot(d, q_im_arr))
        n_re = (c_re + 16) >> PAIR_SHIFT
        n_im = (c_im + 16) >> PAIR_SHIFT
        p = n_re * n_re + n_im * n_im
        if exclude_nid1 >= 0 and h == exclude_nid1:
            continue
        power[h] = p
        if known_nid >= 0 and 3 * h + nid2 == known_nid:
            known_power = p
            continue
        ranked.append((p, h))
    best = max(ranked, key=lambda t: (t[0], -t[1]))
    rest = [t for t in ranked if t[1] != best[1]]
    second = max(rest, key=lambda t: (t[0], -t[1]))
    m_best = ratio(best[0] << 10, energy)
    m_second = ratio(second[0] << 10, energy)
    if known_nid >= 0:
        metric = ratio(known_power << 10, energy)
        nid = known_nid
        second_nid1, second_metric = best[1], m_best
    else:
        metric = m_best
        nid = 3 * best[1] + nid2
        second_nid1, second_metric = second[1], m_second
    return {
        "shift": shift,
        "energy": energy,
        "fail": int(metric < thr),
        "nid": nid,
        "sss_metric": metric,
        "second_nid1": second_nid1,
        "second_metric": second_metric,
        "second_valid": int(second_metric >= thr),
        "power": power,
    }
