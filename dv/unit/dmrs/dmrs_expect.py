"""Expected results of the DMRS detector, written from its section of the specification."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "sss"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "py"))

from sss_expect import RECIP, bitlen, mb, ratio, recip_index, sss_sequence  # noqa: E402
from ffmodel.cordic import cordic  # noqa: E402

PILOTS = 60
NC = 1600


def gold(cinit, length):
    x1 = [1] + [0] * 30
    x2 = [(cinit >> b) & 1 for b in range(31)]
    for n in range(NC + length):
        x1.append((x1[n + 3] + x1[n]) % 2)
        x2.append((x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) % 2)
    return [(x1[n + NC] + x2[n + NC]) % 2 for n in range(length)]


def dmrs_sequence(nid, issb):
    cinit = 2**11 * (issb + 1) * (nid // 4 + 1) + 2**6 * (issb + 1) + nid % 4
    return gold(cinit, 288)


def symbols(nid, issb):
    c = dmrs_sequence(nid, issb)
    return [complex(1 - 2 * c[2 * m], 1 - 2 * c[2 * m + 1]) for m in range(144)]


def cint(z):
    return complex(int(z.real), int(z.imag))


def rnd(z, shift):
    return complex((int(z.real) + (1 << (shift - 1))) >> shift,
                   (int(z.imag) + (1 << (shift - 1))) >> shift)


def normalize(x, sigma):
    if sigma >= 0:
        return x << sigma
    return (x + (1 << (-sigma - 1))) >> -sigma


def sat16(x):
    return max(-32768, min(32767, x))


def read_words(re_re, re_im, antennas):
    words = []
    for a in range(antennas):
        for w in list(range(0, 30)) + list(range(32, 38)) + list(range(39, 55)) \
                + list(range(56, 62)) + list(range(64, 94)) + list(range(96, 112)):
            words.append(128 * a + w)
    return words


def dmrs_detect(re_re, re_im, nid, lmax, ssb_index, thr, antennas):
    top = 0
    for w in read_words(re_re, re_im, antennas):
        for e in range(8):
            top = max(top, mb(int(re_re[w][e])), mb(int(re_im[w][e])))
    sigma = 13 - top

    def y(a, l, k):
        w = 128 * a + 32 * (l - 1) + k // 8
        return complex(normalize(int(re_re[w][k % 8]), sigma), normalize(int(re_im[w][k % 8]), sigma))

    def g(a, n):
        w = 128 * a + 96 + n // 8
        return complex(normalize(int(re_re[w][n % 8]), sigma), normalize(int(re_im[w][n % 8]), sigma))

    v = nid % 4
    k = [v + 4 * j for j in range(PILOTS)]
    seqs = [symbols(nid, i) for i in range(8)]

    # pairs (symbol, j, m, m')
    pairs = []
    for j in range(59):
        pairs.append((1, j, j, j + 1))
        pairs.append((3, j, 84 + j, 85 + j))
    for j in list(range(0, 11)) + list(range(48, 59)):
        m = 60 + j if j < 12 else 24 + j
        pairs.append((2, j, m, m + 1))
    corr = [0j] * 8
    energy = 0
    for l, j, m, m2 in pairs:
        d = sum(y(a, l, k[j]) * y(a, l, k[j + 1]).conjugate() for a in range(antennas))
        dq = rnd(d, 12)
        energy += int(dq.real) ** 2 + int(dq.imag) ** 2
        for i in range(8):
            q = seqs[i][m] * seqs[i][m2].conjugate() / 2
            corr[i] += dq * q.conjugate()
    width = max(max(mb(int(c.real)), mb(int(c.imag))) for c in corr)
    t = max(0, width - 16)
    powers = []
    metrics = []
    for c in corr:
        kr, ki = int(c.real) >> t, int(c.imag) >> t
        p = kr * kr + ki * ki
        powers.append(p)
        metrics.append(ratio(p << (2 * t), energy))
    if ssb_index >= 0:
        allowed = [ssb_index % 4, ssb_index % 4 + 4] if lmax == 4 else [ssb_index % 8]
    else:
        allowed = list(range(8))
    best = min(allowed, key=lambda i: (-powers[i], i))
    metric = metrics[best]
    out = {"sigma": sigma, "issb": best, "dmrs_metric": metric, "metrics": metrics,
           "fail": int(metric < thr)}
    if out["fail"]:
        return out

    r = seqs[best]
    s_d = 0j
    for j in range(PILOTS):
        tt = sum(y(a, 3, k[j]) * y(a, 1, k[j]).conjugate() for a in range(antennas))
        s_d += rnd(tt, 12) * (r[j] * r[84 + j].conjugate() / 2)
    d = sss_sequence(nid)
    s_p = 0j
    for n in range(127):
        u = sum(int(d[n]) * y(a, 2, 56 + n) * g(a, n).conjugate() for a in range(antennas))
        s_p += rnd(u, 12)
    s = s_d + s_p
    width = max(mb(int(s.real)), mb(int(s.imag)))
    shift = max(0, width - 17)
    _, _, phase = cordic(int(s.real) >> shift, int(s.imag) >> shift, vector=True, in_width=18)
    phi = phase - 65536 if phase >= 32768 else phase
    cfo = (phi * 7654 + (1 << 17)) >> 18
    theta = (phi >> 1) % 65536
    w_re, w_im, _ = cordic(16384, 0, phase=theta, vector=False, in_width=18, out_width=19)
    w = complex(w_re, w_im)
    w0_re, w0_im, _ = cordic(16384, 0, phase=phi % 65536, vector=False, in_width=18, out_width=19)
    w0 = complex(w0_re, w0_im)

    h = [[0j] * PILOTS for _ in range(antennas)]
    q_s = 0
    q_n = 0
    for a in range(antennas):
        avg = []
        for j in range(PILOTS):
            p1 = y(a, 1, k[j]) * r[j].conjugate()
            p3 = y(a, 3, k[j]) * r[84 + j].conjugate()
            aa = rnd(p1 * w, 14)
            bb = rnd(p3 * w.conjugate(), 14)
            h2 = aa + bb
            d2 = aa - bb
            q_s += int(h2.real) ** 2 + int(h2.imag) ** 2
            q_n += int(d2.real) ** 2 + int(d2.imag) ** 2
            x = aa + bb
            if 57 <= k[j] <= 181:
                n = k[j] - 56
                gc = sum(g(a, n + m) for m in (-1, 0, 1))
                sc = sum(int(d[n + m]) * y(a, 2, 56 + n + m) for m in (-1, 0, 1))
                e = rnd(gc * w0, 14) + sc
                x += complex((int(e.real) * 181 + 64) >> 7, (int(e.imag) * 181 + 64) >> 7)
                weight = 8192
            elif j < 12 or j >= 48:
                m = 60 + j if j < 12 else 24 + j
                x += y(a, 2, k[j]) * r[m].conjugate()
                weight = 21845
            else:
                weight = 32768
            avg.append(complex((int(x.real) * weight + (1 << 15)) >> 16,
                               (int(x.imag) * weight + (1 << 15)) >> 16))
        for j in range(PILOTS):
            if 2 <= j <= 57:
                taps = (-2, 5, 10, 5, -2)
                total = sum(t * avg[j + m - 2] for m, t in enumerate(taps))
                h[a][j] = complex(sat16((int(total.real) + 8) >> 4), sat16((int(total.imag) + 8) >> 4))
            else:
                h[a][j] = avg[j]
    kappa = max(0, bitlen(max(q_s, q_n)) - 32)
    out.update({
        "phase": phi,
        "residual_cfo": cfo,
        "w": (w_re, w_im),
        "w0": (w0_re, w0_im),
        "h_re": [[int(v.real) for v in row] for row in h],
        "h_im": [[int(v.imag) for v in row] for row in h],
        "signal_power": max(q_s - q_n, 0) >> (kappa + 1),
        "noise_power": q_n >> kappa,
        "power_exp": kappa - 2 * sigma + 32,
    })

    n_safe = max(q_n, 1)
    index, length = recip_index(n_safe)
    recip = RECIP[index]
    tau = length - 8 - antennas
    soft = []
    for l in (1, 2, 3):
        for kk in range(240):
            if kk % 4 == v:
                continue
            if l == 2 and 48 <= kk < 192:
                continue
            x = 0j
            for a in range(antennas):
                if kk < v:
                    hh = h[a][0]
                elif kk > 236 + v:
                    hh = h[a][59]
                else:
                    j, delta = (kk - v) >> 2, (kk - v) % 4
                    hh = complex(((4 - delta) * int(h[a][j].real) + delta * int(h[a][j + 1].real) + 2) >> 2,
                                 ((4 - delta) * int(h[a][j].imag) + delta * int(h[a][j + 1].imag) + 2) >> 2)
                x += hh.conjugate() * y(a, l, kk)
            xq = rnd(x, 12)
            if l == 1:
                xr = rnd(xq * w, 14)
            elif l == 3:
                xr = rnd(xq * w.conjugate(), 14)
            else:
                xr = xq
            for part in (int(xr.real), int(xr.imag)):
                if tau <= 22:
                    u = part << (22 - tau)
                else:
                    u = part >> (tau - 22)
                u = max(-8192, min(8192, u))
                b = (u * recip + (1 << 21)) >> 22
                soft.append(max(-31, min(31, b)))
    out["soft"] = soft
    return out
