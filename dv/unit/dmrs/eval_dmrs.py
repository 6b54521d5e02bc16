"""Residual CFO error and soft-bit sign errors of the model's DMRS detector on the three-path channel."""

import argparse
import os
import sys

import numpy as np
import py3gpp

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "sss"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "py"))
import re_stim  # noqa: E402
from ffmodel.dmrs import dmrs_detect  # noqa: E402

NFFT = 256
CP = 18
STEP = 274
SUBCARRIERS = 240
PATH_DELAYS = (0, 1, 12)
ADVANCE = 9
PEAK = 16000.0
CFO_RANGE = 0.1
CFO_TARGET = 0.02
TIMING_RANGE = 2
MARGIN = 32


def modulate(grid):
    bins = np.zeros((4, NFFT), dtype=complex)
    bins[:, (np.arange(SUBCARRIERS) - SUBCARRIERS // 2) % NFFT] = grid
    symbols = np.fft.ifft(bins, axis=1) * np.sqrt(NFFT)
    return np.concatenate([np.concatenate((s[-CP:], s)) for s in symbols])


def trial(rng, snr_db, antennas):
    nid = int(rng.integers(0, 1008))
    ibar = int(rng.integers(0, 8))
    bits = rng.integers(0, 2, 864)
    grid = re_stim.ssb_grid(nid, ibar, bits)
    tx = np.concatenate((np.zeros(MARGIN), modulate(grid), np.zeros(MARGIN)))
    start = MARGIN + CP
    cfo = rng.uniform(-CFO_RANGE, CFO_RANGE)
    timing = start + int(rng.integers(-TIMING_RANGE, TIMING_RANGE + 1))
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    f = np.arange(SUBCARRIERS) - SUBCARRIERS // 2
    n = np.arange(len(tx))
    rx = np.zeros((antennas, 4, SUBCARRIERS), dtype=complex)
    known = np.zeros((antennas, 4, SUBCARRIERS), dtype=complex)
    for a in range(antennas):
        gains = np.exp(1j * rng.uniform(0, 2 * np.pi, len(PATH_DELAYS))) / np.sqrt(len(PATH_DELAYS))
        y = sum(g * np.roll(tx, d) for g, d in zip(gains, PATH_DELAYS))
        y = y * np.exp(2j * np.pi * cfo * (n - start) / NFFT)
        y = y + sigma * (rng.standard_normal(len(y)) + 1j * rng.standard_normal(len(y)))
        for l in range(4):
            first = timing + STEP * l - ADVANCE
            spectrum = np.fft.fft(y[first:first + NFFT]) / np.sqrt(NFFT)
            rx[a, l] = spectrum[f % NFFT] * np.exp(2j * np.pi * f * ADVANCE / NFFT)
            # channel of the symbol as the equalizer would ideally know it
            delay = np.asarray(PATH_DELAYS)[:, None] + start - timing
            response = np.sum(gains[:, None] * np.exp(-2j * np.pi * delay * f[None, :] / NFFT), axis=0)
            mid = first + NFFT / 2 - start
            known[a, l] = response * np.exp(2j * np.pi * cfo * mid / NFFT)
    re, im = re_stim.rebuf_words(rx, nid % 3, peak=PEAK)
    return nid, ibar, bits, cfo, rx, known, re, im


def known_channel_errors(nid, bits, rx, known):
    """Sign errors of MRC with the true channel of each symbol, as a bound."""
    index = np.asarray(py3gpp.nrPBCHIndices(nid))
    symbol = index // SUBCARRIERS
    k = index % SUBCARRIERS
    x = np.sum(np.conj(known[:, symbol, k]) * rx[:, symbol, k], axis=0)
    values = np.stack((x.real, x.imag), axis=-1).reshape(-1)
    return int(np.sum((values < 0) != (bits == 1)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--snr", type=float, nargs="+", default=[0.0, -3.0])
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--seed", type=int, default=41)
    args = parser.parse_args()
    print(f"{args.trials} trials per SNR, {args.antennas} antennas, three-path channel, "
          f"residual CFO uniform within +-{CFO_RANGE} subcarrier, timing error within "
          f"+-{TIMING_RANGE} samples")
    print("snr_db  cfo_rms_sc  cfo_max_sc  sign_errors  known_channel  issb_errors")
    missed = False
    for snr in args.snr:
        rng = np.random.default_rng([args.seed, int(round(10 * snr)) % 1000])
        cfo_errors = []
        wrong = 0
        bound = 0
        issb_errors = 0
        for _ in range(args.trials):
            nid, ibar, bits, cfo, rx, known, re, im = trial(rng, snr, args.antennas)
            out = dmrs_detect(re, im, nid, 8, -1, 0, args.antennas)
            soft = np.asarray(out["soft"])
            # a zero soft value carries no sign and counts as half an error
            wrong += float(np.sum((soft < 0) & (bits == 0)) + np.sum((soft > 0) & (bits == 1))
                           + 0.5 * np.sum(soft == 0))
            bound += known_channel_errors(nid, bits, rx, known)
            cfo_errors.append(out["residual_cfo"] / 4096.0 - cfo)
            issb_errors += int(out["issb"] != ibar)
        cfo_errors = np.asarray(cfo_errors)
        total = 864 * args.trials
        rms = np.sqrt(np.mean(cfo_errors ** 2))
        print(f"{snr:6.1f}  {rms:10.5f}  {np.max(np.abs(cfo_errors)):10.5f}  "
              f"{wrong / total:11.4f}  {bound / total:13.4f}  {issb_errors:11d}")
        if snr >= 0.0 and rms > CFO_TARGET:
            missed = True
    if missed:
        print(f"residual CFO above the target of {CFO_TARGET} subcarrier RMS at 0 dB or more")
        sys.exit(1)


if __name__ == "__main__":
    main()
