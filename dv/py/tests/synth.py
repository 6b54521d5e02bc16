"""SSBs at the SSB rate built with py3gpp, quantized to ring mantissas."""

import functools

import numpy as np
import py3gpp

SYMBOL = 274
CP = 18


@functools.lru_cache(maxsize=64)
def pbch_indices(nid):
    return np.asarray(py3gpp.nrPBCHIndices(nid))


@functools.lru_cache(maxsize=128)
def reference_grid(nid, ibar):
    """PSS, SSS and PBCH DMRS of one SSB, flattened, read only."""
    grid = np.zeros(240 * 4, dtype=complex)
    grid[np.asarray(py3gpp.nrPSSIndices())] = py3gpp.nrPSS(nid)
    grid[np.asarray(py3gpp.nrSSSIndices())] = py3gpp.nrSSS(nid)
    grid[np.asarray(py3gpp.nrPBCHDMRSIndices(nid))] = py3gpp.nrPBCHDMRS(nid, ibar)
    grid.flags.writeable = False
    return grid


def ssb_grid(nid, ibar, bits):
    grid = reference_grid(int(nid), int(ibar)).copy()
    pairs = np.asarray(bits).reshape(-1, 2)
    grid[pbch_indices(nid)] = ((1 - 2 * pairs[:, 0]) + 1j * (1 - 2 * pairs[:, 1])) / np.sqrt(2)
    return grid.reshape(4, 240)


@functools.lru_cache(maxsize=256)
def _modulated(nid, ibar, bits):
    return modulate(ssb_grid(nid, ibar, np.array(bits)))


def modulate(grid):
    bins = (np.arange(240) - 120) % 256
    out = []
    for symbol in range(4):
        spectrum = np.zeros(256, dtype=complex)
        spectrum[bins] = grid[symbol]
        useful = np.fft.ifft(spectrum) * 16.0
        out.append(np.concatenate((useful[-CP:], useful)))
    return np.concatenate(out)


def stream(nid, ibar, bits, antennas=1, gains=None, cfo_sc=0.0, pss_start=1024,
           length=3072, delay=0.0, noise=0.0, rng=None):
    """Complex SSB-rate samples [antenna][length], unit power per RE."""
    samples = _modulated(int(nid), int(ibar), tuple(int(b) for b in bits))
    if delay:
        spectrum = np.fft.fft(samples)
        freq = np.fft.fftfreq(samples.size)
        samples = np.fft.ifft(spectrum * np.exp(-2j * np.pi * freq * delay))
    if gains is None:
        gains = np.ones(antennas)
    n = np.arange(length)
    out = np.zeros((antennas, length), dtype=complex)
    begin = pss_start - CP
    for a in range(antennas):
        out[a, begin:begin + samples.size] = gains[a] * samples
    out *= np.exp(2j * np.pi * cfo_sc * (n - pss_start) / 256.0)
    if noise:
        out += np.sqrt(noise / 2) * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape))
    return out


def quantize(values, exponent):
    """Ring mantissas at one block exponent for the whole stream."""
    scaled = np.asarray(values) / 2.0**exponent
    re = np.clip(np.round(scaled.real), -512, 511).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -512, 511).astype(np.int64)
    exps = np.full(values.shape[-1], exponent, dtype=np.int64)
    return re, im, exps


def rebuf_words(res, nid2):
    """RE buffer words [antennas x 128][8] of integer REs [antenna, symbol 0..3, 240].

    Symbols 1 to 3 go to words 32 (l - 1) + k / 8 and the PSS channel estimate
    d(n) R(56 + n) of symbol 0 to words 96 + n / 8, as the demodulator writes them.
    """
    res = np.asarray(res)
    antennas = res.shape[0]
    words = np.zeros((antennas, 128, 8), dtype=complex)
    for symbol in (1, 2, 3):
        words[:, 32 * (symbol - 1):32 * (symbol - 1) + 30] = res[:, symbol].reshape(antennas, 30, 8)
    estimate = np.zeros((antennas, 128), dtype=complex)
    estimate[:, :127] = np.asarray(py3gpp.nrPSS(nid2)) * res[:, 0, 56:183]
    words[:, 96:112] = estimate.reshape(antennas, 16, 8)
    words = words.reshape(antennas * 128, 8)
    return words.real.astype(np.int64), words.imag.astype(np.int64)
