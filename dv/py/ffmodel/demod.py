"""SSB demodulator: FFT windows, derotation, resource elements, PSS estimate and metric."""

import numpy as np

from . import fft
from .common import as_int, bitlen
from .fine_sync import align, derotate, rotator_cos_sin
from .sequences import pss

SYMBOL = 274
CP = 18
SUBCARRIERS = 240
PSS_FIRST = 56
PSS_LEN = 127
WORDS = 128


def frame_starts(fine_timing, advance):
    limit = min(int(advance), CP)
    return [int(fine_timing) + SYMBOL * symbol - limit for symbol in range(4)], limit


def bin_subcarriers():
    """(bins, subcarriers, signed frequencies) of the bins that carry SSB subcarriers."""
    bins = np.arange(256)
    freq = np.where(bins < 128, bins, bins - 256)
    k = freq + 120
    carry = (k >= 0) & (k < SUBCARRIERS)
    return bins[carry], k[carry], freq[carry]


CARRY_BINS, CARRY_SUBCARRIERS, CARRY_FREQ = bin_subcarriers()
ORDER = np.argsort(CARRY_SUBCARRIERS)
SUBCARRIER_BINS = CARRY_BINS[ORDER]
SUBCARRIER_FREQ = CARRY_FREQ[ORDER]


def pss_metric(h_re, h_im):
    """Frequency-domain PSS metric of channel estimates [antennas][127]."""
    h_re = as_int(h_re)
    h_im = as_int(h_im)
    sum_re = h_re.sum(axis=-1)
    sum_im = h_im.sum(axis=-1)
    numerator = int((sum_re**2 + sum_im**2).sum())
    denominator = int((h_re**2 + h_im**2).sum())
    beta = max(0, bitlen(denominator) - 24)
    numerator >>= beta
    denominator >>= beta
    if denominator == 0:
        return 0
    return min(127, (2 * numerator + denominator) // (2 * denominator))


def demod(x_re, x_im, exp, first, sync, advance, symbol_phase, antennas):
    """Bit-accurate demodulation of one candidate."""
    x_re = as_int(x_re)[:antennas]
    x_im = as_int(x_im)[:antennas]
    exps = as_int(exp)
    t_f = int(sync["fine_timing"])
    cfo = int(sync["cfo"])
    nid2 = int(sync["nid2"])
    starts, limit = frame_starts(t_f, advance)

    # exponent probes
    block_low = (starts[0] >> 8) << 8
    block_high = (((starts[3] + 255) >> 8) + 1) << 8
    e_c = int(exps[max(block_low - first, 0):min(block_high - first, exps.size)].max())

    # aligned and derotated symbols [antenna, symbol, n]
    index = np.array([[s + n for n in range(256)] for s in starts], dtype=np.int64)
    local = index - first
    u_re, u_im = align(x_re[:, local], x_im[:, local], exps[local], e_c)
    y_re, y_im = derotate(u_re, u_im, index, cfo, t_f)
    rssi_energy = int((u_re**2 + u_im**2).sum())

    # frames in send order (symbol major, antenna minor)
    frames_re = (8 * y_re).transpose(1, 0, 2).reshape(-1, 256)
    frames_im = (8 * y_im).transpose(1, 0, 2).reshape(-1, 256)
    spec_re, spec_im, out_exps, _ = fft.fft(frames_re, frames_im, e_c)
    shifts = fft.shift_count(frames_re, frames_im)
    re_exp = e_c + int(shifts.max())

    # resource elements [frame, subcarrier]
    symbols = np.repeat(np.arange(4), antennas)
    phi = (256 * SUBCARRIER_FREQ[None, :] * limit + symbols[:, None] * int(symbol_phase)) & 0xFFFF
    i = ((phi + 32) >> 6) & 1023
    w_re, w_im = rotator_cos_sin(i)
    x_bin_re = spec_re[:, SUBCARRIER_BINS]
    x_bin_im = spec_im[:, SUBCARRIER_BINS]
    v_re = x_bin_re * w_re - x_bin_im * w_im
    v_im = x_bin_re * w_im + x_bin_im * w_re
    sigma = (re_exp - out_exps)[:, None]
    shift = 11 + sigma
    half = np.left_shift(1, shift - 1)
    res_re = np.clip((v_re + half) >> shift, -32768, 32767)
    res_im = np.clip((v_im + half) >> shift, -32768, 32767)
    res_re = res_re.reshape(4, antennas, SUBCARRIERS)
    res_im = res_im.reshape(4, antennas, SUBCARRIERS)

    # RE buffer words
    rebuf_re = np.zeros((antennas * WORDS, 8), dtype=np.int64)
    rebuf_im = np.zeros((antennas * WORDS, 8), dtype=np.int64)
    written = np.zeros(antennas * WORDS, dtype=bool)
    d = pss(nid2)
    h_re = d * res_re[0, :, PSS_FIRST:PSS_FIRST + PSS_LEN]
    h_im = d * res_im[0, :, PSS_FIRST:PSS_FIRST + PSS_LEN]
    for a in range(antennas):
        base = WORDS * a
        for symbol in range(1, 4):
            words = base + 32 * (symbol - 1) + np.arange(30)
            rebuf_re[words] = res_re[symbol, a].reshape(30, 8)
            rebuf_im[words] = res_im[symbol, a].reshape(30, 8)
            written[words] = True
        estimate_re = np.append(h_re[a], 0).reshape(16, 8)
        estimate_im = np.append(h_im[a], 0).reshape(16, 8)
        rebuf_re[base + 96:base + 112] = estimate_re
        rebuf_im[base + 96:base + 112] = estimate_im
        written[base + 96:base + 112] = True

    return {
        "frames_re": frames_re,
        "frames_im": frames_im,
        "shifts": shifts,
        "e_c": e_c,
        "re_exp": re_exp,
        "pss_metric": pss_metric(h_re, h_im),
        "rssi_energy": rssi_energy,
        "rssi_exp": e_c,
        "rebuf_re": rebuf_re,
        "rebuf_im": rebuf_im,
        "written": written,
        "res_re": res_re,
        "res_im": res_im,
    }


def demod_float(x, first, sync, advance, symbol_phase, antennas):
    """Floating-point demodulation on complex ingress-scale samples.

    REs are 16 times the DFT of the derotated window, as the bit-accurate REs
    times 2^re_exp. Returns the REs [symbol, antenna, 240], the PSS channel
    estimate [antenna, 127], the PSS metric (unrounded) and the RSSI energy.
    """
    x = np.asarray(x, dtype=complex)[:antennas]
    t_f = int(sync["fine_timing"])
    cfo = float(sync["cfo"])
    nid2 = int(sync["nid2"])
    starts, limit = frame_starts(t_f, advance)
    index = np.array([[s + n for n in range(256)] for s in starts], dtype=np.int64)
    u = x[:, index - first]
    y = u * np.exp(-2j * np.pi * cfo * (index - t_f) / 2.0**20)
    spectra = np.fft.fft(16.0 * y, axis=-1)
    freq = SUBCARRIER_FREQ
    phase = (freq[None, :] * limit / 256.0 + np.arange(4)[:, None] * int(symbol_phase) / 65536.0)
    res = spectra[:, :, SUBCARRIER_BINS] * np.exp(2j * np.pi * phase)[None, :, :]
    res = res.transpose(1, 0, 2)
    h = pss(nid2) * res[0, :, PSS_FIRST:PSS_FIRST + PSS_LEN]
    n_value = np.sum(np.abs(h.sum(axis=-1)) ** 2)
    d_value = np.sum(np.abs(h) ** 2)
    metric = 0.0 if d_value == 0 else min(127.0, n_value / d_value)
    return {
        "res": res,
        "pss_estimate": h,
        "pss_metric": metric,
        "rssi_energy": float(np.sum(np.abs(u) ** 2)),
    }
