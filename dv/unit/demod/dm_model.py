"""Bit-exact expectation of the SSB demodulator, written from its section of the microarchitecture specification.

The unit test takes its expected values from the project's reference model and checks them
against this independent reading of the same section. The FFT engine arithmetic comes from the
FFT unit's own model.
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "fine_sync"))
sys.path.insert(0, str(HERE.parent / "fft"))

import fs_model  # noqa: E402
from fft_model import fft_model, shift_count  # noqa: E402

SYMBOL_STRIDE = 274
MAX_ADVANCE = 18
SSB_SPAN = 1077
WORDS_PER_ANT = 128
PSS_WORD = 96


def sat16(v):
    return np.clip(v, -32768, 32767)


def narrow(v, sigma):
    total = 11 + sigma
    return sat16((v + (1 << (total - 1))) >> total)


def pss_metric(h_re, h_im):
    h_re = np.asarray(h_re, dtype=np.int64)
    h_im = np.asarray(h_im, dtype=np.int64)
    s_re = h_re.sum(axis=1)
    s_im = h_im.sum(axis=1)
    n = int((s_re * s_re + s_im * s_im).sum())
    d = int((h_re * h_re + h_im * h_im).sum())
    beta = max(0, d.bit_length() - 24)
    n >>= beta
    d >>= beta
    if d == 0:
        return 0
    return min(127, (2 * n + d) // (2 * d))


def demod(x_re, x_im, exp, first, sync, advance, symbol_phase, antennas):
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    exp = np.asarray(exp, dtype=np.int64)
    t_f = int(sync["fine_timing"])
    cfo = int(sync["cfo"])
    d_pss = fs_model.pss_d(int(sync["nid2"]))
    adv = min(int(advance), MAX_ADVANCE)
    starts = [t_f - adv + SYMBOL_STRIDE * sym for sym in range(4)]
    e_c = fs_model.block_max_exp(exp, first, starts[0], starts[0] + SSB_SPAN)

    frames = []
    rssi = 0
    for sym in range(4):
        index = starts[sym] + np.arange(256)
        pos = index - first
        shift = e_c - exp[pos]
        for a in range(antennas):
            u_re = fs_model.align(x_re[a, pos], shift)
            u_im = fs_model.align(x_im[a, pos], shift)
            rssi += int((u_re * u_re + u_im * u_im).sum())
            y_re, y_im = fs_model.derotate(u_re, u_im, index, t_f, cfo)
            frames.append((sym, a, 8 * y_re, 8 * y_im))
    shifts = [shift_count(f[2], f[3]) for f in frames]
    re_exp = e_c + max(shifts)

    rebuf_re = np.zeros((antennas * WORDS_PER_ANT, 8), dtype=np.int64)
    rebuf_im = np.zeros((antennas * WORDS_PER_ANT, 8), dtype=np.int64)
    written = np.zeros(antennas * WORDS_PER_ANT, dtype=bool)
    h_re = np.zeros((antennas, 127), dtype=np.int64)
    h_im = np.zeros((antennas, 127), dtype=np.int64)
    bins = np.arange(256)
    freq = np.where(bins < 128, bins, bins - 256)
    for (sym, a, d_re, d_im), s in zip(frames, shifts):
        x_out_re, x_out_im, out_exp, s_total, _ = fft_model(d_re, d_im, False, e_c)
        assert s_total == s
        sigma = re_exp - out_exp
        phase = (256 * freq * adv + sym * int(symbol_phase)) % 65536
        k = ((phase + 32) >> 6) & 1023
        c, sn = fs_model.cos_sin(k)
        r_re = narrow(x_out_re * c - x_out_im * sn, sigma)
        r_im = narrow(x_out_re * sn + x_out_im * c, sigma)
        sub = freq + 120
        used = (sub >= 0) & (sub < 240)
        if sym == 0:
            j = sub - 56
            sel = used & (j >= 0) & (j < 127)
            h_re[a, j[sel]] = r_re[sel] * d_pss[j[sel]]
            h_im[a, j[sel]] = r_im[sel] * d_pss[j[sel]]
            for w in range(16):
                word = a * WORDS_PER_ANT + PSS_WORD + w
                for e in range(8):
                    jj = 8 * w + e
                    if jj < 127:
                        rebuf_re[word, e] = h_re[a, jj]
                        rebuf_im[word, e] = h_im[a, jj]
                written[word] = True
        else:
            for b in np.nonzero(used)[0]:
                kk = sub[b]
                word = a * WORDS_PER_ANT + 32 * (sym - 1) + kk // 8
                rebuf_re[word, kk % 8] = r_re[b]
                rebuf_im[word, kk % 8] = r_im[b]
                written[word] = True

    return {
        "frames_re": [f[2] for f in frames],
        "frames_im": [f[3] for f in frames],
        "shifts": shifts,
        "e_c": e_c,
        "re_exp": re_exp,
        "pss_metric": pss_metric(h_re, h_im),
        "rssi_energy": rssi,
        "rssi_exp": e_c,
        "rebuf_re": rebuf_re,
        "rebuf_im": rebuf_im,
        "written": written,
        "h_re": h_re,
        "h_im": h_im,
    }
