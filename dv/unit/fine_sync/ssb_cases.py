"""SSB-rate test signals in ring format (10-bit mantissas with block exponents)."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

from ffwave.frame import Numerology  # noqa: E402
from ffwave.ssb import PBCH_BITS, ssb_grid  # noqa: E402
from ffwave.waveform import PATH_DELAYS, modulate_ssb  # noqa: E402

SYMBOL_STRIDE = 274
MANT_MAX = 511
MANT_MIN = -512


def symbol_phase_step(f0_hz, scs_khz):
    """SYMBOL_PHASE of the interface specification for an SSB centre at f0_hz."""
    frac = (f0_hz * SYMBOL_STRIDE) % (256 * scs_khz * 1000) / (256 * scs_khz * 1000)
    return int(round(65536 * frac)) % 65536


def ssb_signal(rng, nid, pss_start, first, length, antennas, cfo_sc=0.0, channel="none",
               snr_db=None, f0_hz=0, scs_khz=15, symbol_phase=False, ibar=0):
    """Complex SSB-rate samples [antenna][n], index 0 at absolute index first, unit RE power."""
    num = Numerology(scs_khz, 0)
    bits = rng.integers(0, 2, PBCH_BITS)
    grid = ssb_grid(nid, ibar, bits)
    starts = [pss_start + s * SYMBOL_STRIDE for s in range(4)]
    if symbol_phase:
        # carrier restarted at each useful-part start, continuous down-conversion
        phases = [-((f0_hz * s) % num.sample_rate) / num.sample_rate for s in starts]
    else:
        phases = [0.0] * 4
    tx = modulate_ssb(num, grid, phases)
    n = np.arange(length) + first
    base = np.zeros(length, dtype=complex)
    begin = pss_start - num.cp - first
    base[begin:begin + len(tx)] = tx
    out = np.zeros((antennas, length), dtype=complex)
    rotation = np.exp(2j * np.pi * cfo_sc * n / 256.0)
    for a in range(antennas):
        if channel == "three_path":
            theta = rng.uniform(0, 2 * np.pi, len(PATH_DELAYS))
            gains = np.exp(1j * theta) / np.sqrt(len(PATH_DELAYS))
            delays = PATH_DELAYS
        elif channel == "three_path_cancel":
            # the paths at 0 and 1 sample nearly opposite, so the 12-sample path has the peak lag
            theta = rng.uniform(0, 2 * np.pi) + np.array([0.0, 0.9 * np.pi, rng.uniform(0, 2 * np.pi)])
            gains = np.exp(1j * theta) / np.sqrt(len(PATH_DELAYS))
            delays = PATH_DELAYS
        else:
            gains, delays = [1.0], [0]
        rx = np.zeros(length, dtype=complex)
        for g, d in zip(gains, delays):
            rx[d:] += g * base[:length - d]
        out[a] = rx * rotation
    if snr_db is not None:
        var = 10.0 ** (-snr_db / 10.0)
        out += np.sqrt(var / 2) * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape))
    return out, bits


def to_ring(rng, signal, first, level=2400.0, exp_base=3, exp_spread=1):
    """Scale to ingress units, then quantize per 256-sample block with its own exponent."""
    scaled = signal * level
    length = signal.shape[1]
    exp = np.zeros(length, dtype=np.int64)
    re = np.zeros(signal.shape, dtype=np.int64)
    im = np.zeros(signal.shape, dtype=np.int64)
    index = np.arange(length) + first
    for block in np.unique(index >> 8):
        sel = (index >> 8) == block
        e = exp_base + int(rng.integers(0, exp_spread + 1))
        exp[sel] = e
        re[:, sel] = np.clip(np.round(scaled[:, sel].real / 2.0**e), MANT_MIN, MANT_MAX)
        im[:, sel] = np.clip(np.round(scaled[:, sel].imag / 2.0**e), MANT_MIN, MANT_MAX)
    return re, im, exp
