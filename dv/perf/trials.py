"""Candidate windows at the SSB rate for the acceptance measurements."""

import multiprocessing
import os
import pathlib
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "py"))

from ffmodel import chain, ingress, ring  # noqa: E402
from ffwave.frame import Numerology  # noqa: E402
from ffwave.ssb import PBCH_BITS, ssb_grid  # noqa: E402
from ffwave.waveform import FULL_SCALE, PATH_DELAYS, SSB_RE_POWER, modulate_ssb  # noqa: E402

SCS_KHZ = 30
BLOCK = 256
STREAM_BLOCKS = 8
STREAM = STREAM_BLOCKS * BLOCK
SYMBOL = 274
CP = 18
SSB_LAST = 1077
HALF_RANGE = 16
ADVANCE = 4
PEAK_FRACTION = 0x80
HEADROOM = 1
EXP_FLOOR = 0
LEVEL = 0.25
LMAX = 8
MAX_CFO_SC = 1.25
F0_LOW_HZ = 3_300_000_000
F0_HIGH_HZ = 4_200_000_000

# search hypotheses at half-subcarrier steps, in 2^-12 subcarrier
COARSE_STEPS = np.arange(-2, 3) * 2048

# quantization set, per-RE SNR in dB
QUANT_SNR_DB = (-6.0, -5.5, -5.0, -4.5, -4.0, -3.5, -3.0)
QUANT_TRIALS = 2000
NOISE_WINDOWS = 10000
FALSE_ALARM = 0.01

# seed families
SET_QUANT = 1
SET_NOISE = 2
SET_DETECT = 3
SET_CFO = 4
BASE_SEED = 20_250

NUM = Numerology(SCS_KHZ, 0)


@dataclass
class Trial:
    key: tuple
    snr_db: float
    antennas: int
    nid: int
    ibar: int
    bits: np.ndarray
    cfo_sc: float
    pss_start: int
    coarse: int
    coarse_cfo: int
    symbol_phase: int
    x: np.ndarray
    samples: np.ndarray

    @property
    def seed(self):
        return "-".join(str(part) for part in self.key)

    @property
    def window(self):
        return self.coarse - CP - HALF_RANGE, self.coarse + SSB_LAST + HALF_RANGE


def symbol_phase_register(f0_hz):
    rate = NUM.sample_rate
    return int(round(65536.0 * ((f0_hz * SYMBOL) % rate) / rate)) % 65536


def make_trial(family, antennas, number, snr_db, signal=True):
    """One window. The draws depend on the key only, so the SNR scales the same noise."""
    key = (BASE_SEED, family, antennas, number)
    draw_rng, noise_rng = (np.random.default_rng(s) for s in np.random.SeedSequence(list(key)).spawn(2))
    nid = int(draw_rng.integers(0, 1008))
    ibar = int(draw_rng.integers(0, LMAX))
    bits = draw_rng.integers(0, 2, PBCH_BITS)
    cfo_sc = float(draw_rng.uniform(-MAX_CFO_SC, MAX_CFO_SC))
    pss_start = 2 * BLOCK + int(draw_rng.integers(0, BLOCK))
    # every path within the fine-sync lags
    coarse = pss_start - int(draw_rng.integers(-HALF_RANGE, HALF_RANGE - PATH_DELAYS[-1] + 1))
    f0_hz = int(draw_rng.integers(F0_LOW_HZ, F0_HIGH_HZ))
    path_phases = draw_rng.uniform(0.0, 2.0 * np.pi, (antennas, len(PATH_DELAYS)))
    noise = noise_rng.standard_normal((2, antennas, STREAM))

    # nearest search hypothesis
    coarse_cfo = int(COARSE_STEPS[np.argmin(np.abs(COARSE_STEPS - cfo_sc * 4096.0))])

    n = np.arange(STREAM)
    x = np.zeros((antennas, STREAM), dtype=complex)
    if signal:
        # carrier restarted at every useful-part start
        starts = [pss_start + SYMBOL * s for s in range(4)]
        phases = [-((f0_hz * s) % NUM.sample_rate) / NUM.sample_rate for s in starts]
        tx = modulate_ssb(NUM, ssb_grid(nid, ibar, bits), phases)
        base = np.zeros(STREAM, dtype=complex)
        base[pss_start - CP:pss_start - CP + tx.size] = tx
        for antenna in range(antennas):
            for theta, delay in zip(path_phases[antenna], PATH_DELAYS):
                x[antenna, delay:] += np.exp(1j * theta) / np.sqrt(len(PATH_DELAYS)) * base[:STREAM - delay]
        x *= np.exp(2j * np.pi * cfo_sc * n / BLOCK)
    noise_var = 10.0 ** (-snr_db / 10.0) if snr_db is not None else 1.0
    x += np.sqrt(noise_var / 2.0) * (noise[0] + 1j * noise[1])

    signal_power = SSB_RE_POWER / BLOCK if signal else 0.0
    x *= LEVEL * FULL_SCALE / np.sqrt(signal_power + noise_var)
    parts = np.stack((np.round(x.real), np.round(x.imag)), axis=-1)
    samples = np.clip(parts, -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    return Trial(key, snr_db, antennas, nid, ibar, bits, cfo_sc, pss_start, coarse, coarse_cfo,
                 symbol_phase_register(f0_hz), x, samples)


def presented(trial, base=0):
    """Ingress output at D = 0, as the ring receives it, with indices offset by base."""
    return ingress.run(trial.samples, base, 0, 0, EXP_FLOOR, HEADROOM, trial.antennas)


def ring_window(trial, out, base=0):
    first, last = trial.window
    held = ring.window(out["ssb_index"], out["ssb_exp"], out["ssb_bad"], out["ssb_mantissa"],
                       first + base, last + base)
    if held["status"] != "complete":
        raise RuntimeError(f"trial {trial.seed}: window {held['status']}")
    return held


def settings(trial, thresholds=(0, 0, 0)):
    return chain.Settings(pss_quality_min=int(thresholds[0]), sss_metric_min=int(thresholds[1]),
                          dmrs_metric_min=int(thresholds[2]), peak_fraction=PEAK_FRACTION,
                          half_range=HALF_RANGE, advance=ADVANCE, symbol_phase=trial.symbol_phase,
                          lmax=LMAX, antennas=trial.antennas)


def candidate(trial, base=0):
    first, last = trial.window
    return chain.Candidate(coarse_timing=trial.coarse + base, coarse_cfo=trial.coarse_cfo,
                           nid2=trial.nid % 3, window_first=first + base, window_last=last + base)


def run_fixed(trial, thresholds=(0, 0, 0), base=0, out=None):
    held = ring_window(trial, presented(trial, base) if out is None else out, base)
    return chain.process(held["re"], held["im"], held["exp"], held["first"], candidate(trial, base),
                         settings(trial, thresholds))


def run_float(trial):
    return chain.process_float(trial.x, 0, candidate(trial), settings(trial))


def summary(out):
    """Metrics and identity of a candidate run with zero thresholds."""
    sync = out["sync"]
    ident = out.get("sss")
    det = out.get("dmrs")
    if ident is None or det is None:
        raise RuntimeError(f"candidate ended early with zero thresholds: {out['end']}")
    return (float(sync["pss_quality"]), float(ident["sss_metric"]), float(det["dmrs_metric"]),
            int(ident["nid"]), float(sync["cfo"]) + float(det["residual_cfo"]))


def workers():
    return int(os.environ.get("PERF_JOBS", os.cpu_count() or 1))


def pool_map(function, tasks):
    """Map over tasks on every core, in task order."""
    with multiprocessing.Pool(workers()) as pool:
        return pool.map(function, tasks, chunksize=max(1, len(tasks) // (16 * workers())))
