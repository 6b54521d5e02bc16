"""RE buffer contents of one candidate, built in the frequency domain with py3gpp."""

import numpy as np
import py3gpp

SUBCARRIERS = 240
WORDS = 128
PATH_DELAYS = (0, 1, 12)
NFFT = 256
SYMBOL_STEP = 274


def ssb_grid(nid, ibar, bits):
    grid = np.zeros(SUBCARRIERS * 4, dtype=complex)
    grid[np.asarray(py3gpp.nrPSSIndices())] = py3gpp.nrPSS(nid)
    grid[np.asarray(py3gpp.nrSSSIndices())] = py3gpp.nrSSS(nid)
    grid[np.asarray(py3gpp.nrPBCHDMRSIndices(nid))] = py3gpp.nrPBCHDMRS(nid, ibar)
    bits = np.asarray(bits).reshape(-1, 2)
    qpsk = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    grid[np.asarray(py3gpp.nrPBCHIndices(nid))] = qpsk
    return grid.reshape(4, SUBCARRIERS)


def channel(rng, channel_kind, antennas):
    k = np.arange(SUBCARRIERS) - SUBCARRIERS // 2
    out = []
    for _ in range(antennas):
        if channel_kind == "three_path":
            theta = rng.uniform(0, 2 * np.pi, len(PATH_DELAYS))
            gains = np.exp(1j * theta) / np.sqrt(len(PATH_DELAYS))
            h = sum(g * np.exp(-2j * np.pi * k * d / NFFT) for g, d in zip(gains, PATH_DELAYS))
        else:
            h = np.exp(1j * rng.uniform(0, 2 * np.pi)) * np.ones(SUBCARRIERS)
        out.append(h)
    return np.array(out)


def received(rng, cells, snr_db, antennas, channel_kind="three_path", cfo_sc=0.0):
    """Per antenna the 4 x 240 received grid, noise at unit RE power over snr."""
    rx = np.zeros((antennas, 4, SUBCARRIERS), dtype=complex)
    truth = []
    for cell in cells:
        bits = rng.integers(0, 2, 864)
        grid = ssb_grid(cell["nid"], cell.get("ibar", 0), bits)
        h = channel(rng, channel_kind, antennas) * 10 ** (cell.get("power_db", 0.0) / 20)
        # a cell that arrives later than the FFT window's reference turns the subcarriers
        h = h * np.exp(-2j * np.pi * (np.arange(SUBCARRIERS) - SUBCARRIERS // 2) * cell.get("delay", 0) / NFFT)
        drift = np.exp(2j * np.pi * cfo_sc * SYMBOL_STEP * np.arange(4) / NFFT)
        rx += h[:, None, :] * grid[None, :, :] * drift[None, :, None]
        truth.append({"bits": bits, "h": h})
    if snr_db is not None:
        sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
        rx += sigma * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
    return rx, truth


def rebuf_words(rx, nid2, peak=20000.0, rng=None):
    """Quantized RE buffer words [antennas x 128][8] (re, im), layout of the RE buffer."""
    antennas = rx.shape[0]
    pss = np.asarray(py3gpp.nrPSS(nid2))
    scale = peak / max(np.max(np.abs(rx.real)), np.max(np.abs(rx.imag)))
    q = np.round(rx * scale)
    re = np.zeros((antennas * WORDS, 8), dtype=np.int64)
    im = np.zeros((antennas * WORDS, 8), dtype=np.int64)
    for a in range(antennas):
        for l in range(1, 4):
            for k in range(SUBCARRIERS):
                w = WORDS * a + 32 * (l - 1) + k // 8
                re[w, k % 8] = q[a, l, k].real
                im[w, k % 8] = q[a, l, k].imag
        for j in range(127):
            w = WORDS * a + 96 + j // 8
            re[w, j % 8] = pss[j] * q[a, 0, 56 + j].real
            im[w, j % 8] = pss[j] * q[a, 0, 56 + j].imag
        if rng is not None:
            # words the demodulator leaves unwritten hold stale data
            for w in list(range(30, 32)) + list(range(62, 64)) + list(range(94, 96)) + list(range(112, 128)):
                re[WORDS * a + w] = rng.integers(-32768, 32768, 8)
                im[WORDS * a + w] = rng.integers(-32768, 32768, 8)
    return np.clip(re, -32768, 32767), np.clip(im, -32768, 32767)
