"""Received sample stream of one or more cells, quantized to 16-bit I/Q."""

import math

import numpy as np

from .frame import SSB_LAST, Numerology
from .ssb import PBCH_BITS, SUBCARRIERS, SYMBOLS, ssb_grid

FULL_SCALE = 32768
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
PATH_DELAYS = (0, 1, 12)
SSB_RE_POWER = (127 + 240 + 223 + 240) / SYMBOLS


class Cell:
    def __init__(self, spec):
        self.nid = int(spec["nid"])
        if not 0 <= self.nid <= 1007:
            raise ValueError(f"N_ID {self.nid} out of range")
        self.ssb_indices = [int(i) for i in spec.get("ssb_indices", [0])]
        self.power_db = float(spec.get("power_db", 0.0))
        self.cfo_sc = float(spec.get("cfo_sc", 0.0))
        self.delay = int(spec.get("delay", 0))
        self.f0_offset_hz = int(spec.get("f0_offset_hz", 0))


class WaveSpec:
    def __init__(self, wave):
        self.num = Numerology(
            int(wave["scs_khz"]),
            int(wave.get("decimation", 0)),
            wave.get("ssb_case"),
            wave.get("lmax"),
        )
        self.antennas = int(wave.get("antennas", 1))
        if self.antennas not in (1, 2):
            raise ValueError("one or two antennas")
        self.samples = int(wave["samples"])
        if self.samples <= 0 or self.samples % 2:
            raise ValueError("sample count must be positive and even")
        self.frame_start = int(wave.get("frame_start", 0))
        self.period_ms = int(wave.get("period_ms", 20))
        if self.period_ms not in (5, 10, 20, 40, 80, 160):
            raise ValueError(f"SSB period {self.period_ms} ms not defined")
        self.burst_half_frame = int(wave.get("burst_half_frame", 0))
        self.clock_drift = float(wave.get("clock_drift", 0.0))
        self.period_samples = self.period_ms // 5 * self.num.half_frame
        self.f0_hz = int(wave.get("f0_hz", 0))
        self.symbol_phase = bool(wave.get("symbol_phase", True))
        self.ssb_offset_hz = float(wave.get("ssb_offset_hz", 0.0))
        self.channel = wave.get("channel", "none")
        if self.channel not in ("none", "three_path"):
            raise ValueError(f"unknown channel {self.channel}")
        snr = wave.get("snr_db")
        self.snr_db = None if snr is None else float(snr)
        self.level = float(wave.get("level", 0.25))
        self.cells = [Cell(c) for c in wave.get("cells", [])]
        for cell in self.cells:
            for index in cell.ssb_indices:
                if not 0 <= index < len(self.num.ssb_first_symbols):
                    raise ValueError(f"SSB index {index} not in the burst")


def symbol_phase_cycles(f0_hz, useful_start, sample_rate):
    """Carrier phase of TS 38.211 5.4 left on a symbol by a continuous down-conversion.

    The transmitter restarts its carrier at the useful-part start, so the
    received symbol carries -f0 * t_start in cycles (t from stream sample 0).
    Integer arithmetic keeps the result exact for any f0.
    """
    return -((f0_hz * useful_start) % sample_rate) / sample_rate


def modulate_ssb(num, grid, phases, delay=0.0):
    """Four OFDM symbols with normal cyclic prefix, unit power per RE after an nfft-point FFT.

    A fractional delay in input samples is applied to each symbol as a phase
    ramp over the subcarriers, before the cyclic prefix is copied.
    """
    subcarriers = np.arange(SUBCARRIERS) - SUBCARRIERS // 2
    bins = subcarriers % num.nfft
    ramp = np.exp(-2j * np.pi * subcarriers * delay / num.nfft)
    out = []
    for symbol in range(SYMBOLS):
        spectrum = np.zeros(num.nfft, dtype=complex)
        spectrum[bins] = grid[symbol] * ramp
        useful = np.fft.ifft(spectrum) * np.sqrt(num.nfft)
        useful = useful * np.exp(2j * np.pi * phases[symbol])
        out.append(np.concatenate((useful[-num.cp:], useful)))
    return np.concatenate(out)


def clock_offset(spec, sample):
    """Delay in input samples that the drifting sample clock gives a signal sent at an input sample.

    The offset is zero at stream sample 0 and grows by clock_drift every burst period.
    """
    return spec.clock_drift * sample / spec.period_samples


def ssb_occurrences(spec, cell):
    """Every SSB of a cell that overlaps the stream, in time order."""
    num = spec.num
    period = spec.period_ms // 5
    ssb_len = SYMBOLS * (num.nfft + num.cp)
    origin = spec.frame_start + cell.delay
    first = (-origin) // num.half_frame - 1
    last = (spec.samples - origin) // num.half_frame + 1
    found = []
    for half_frame in range(first, last + 1):
        if (half_frame - spec.burst_half_frame) % period:
            continue
        for index in cell.ssb_indices:
            pss_start = origin + half_frame * num.half_frame + num.pss_offset(index)
            begin = pss_start - num.cp
            if begin + ssb_len <= 0 or begin >= spec.samples:
                continue
            found.append((pss_start, half_frame, index))
    found.sort()
    return found


def generate(wave, seed):
    spec = WaveSpec(wave)
    num = spec.num
    seeds = np.random.SeedSequence(seed).spawn(3)
    bit_rng = np.random.default_rng(seeds[0])
    channel_rng = np.random.default_rng(seeds[1])
    noise_rng = np.random.default_rng(seeds[2])

    n = np.arange(spec.samples)
    stream = np.zeros((spec.antennas, spec.samples), dtype=complex)
    ssb_len = SYMBOLS * (num.nfft + num.cp)
    signal_power = 0.0
    truth_ssbs = []
    truth_cells = []

    # per-cell waveform
    for cell_number, cell in enumerate(spec.cells):
        amplitude = 10.0 ** (cell.power_db / 20.0)
        signal_power += amplitude**2 * SSB_RE_POWER / num.nfft
        tx = np.zeros(spec.samples, dtype=complex)
        for nominal, half_frame, index in ssb_occurrences(spec, cell):
            bits = bit_rng.integers(0, 2, PBCH_BITS)
            ibar = num.ibar(index, half_frame & 1)
            starts = [nominal + s * (num.nfft + num.cp) for s in range(SYMBOLS)]
            if spec.symbol_phase:
                phases = [symbol_phase_cycles(spec.f0_hz + cell.f0_offset_hz, s, num.sample_rate) for s in starts]
            else:
                phases = [0.0] * SYMBOLS
            offset = clock_offset(spec, nominal)
            shift = math.floor(offset + 0.5)
            samples = modulate_ssb(num, ssb_grid(cell.nid, ibar, bits), phases, offset - shift)
            pss_start = nominal + shift
            begin = pss_start - num.cp
            low = max(begin, 0)
            high = min(begin + ssb_len, spec.samples)
            tx[low:high] = samples[low - begin:high - begin]
            truth_ssbs.append({
                "cell": cell_number,
                "nid": cell.nid,
                "ssb_index": index,
                "half_frame": half_frame,
                "ibar": ibar,
                "pss_start": pss_start,
                "last_sample": begin + ssb_len - 1,
                "nominal_pss_start": nominal,
                "clock_offset": offset,
                "ring_last": num.ring_index(pss_start) + SSB_LAST,
                "complete": begin >= 0 and begin + ssb_len <= spec.samples,
                "symbol_phase_cycles": phases,
                "pbch_bits": [int(b) for b in bits],
            })
        tx *= np.exp(2j * np.pi * (spec.ssb_offset_hz + cell.f0_offset_hz) * n / num.sample_rate)

        # channel and frequency offset per antenna
        rotation = amplitude * np.exp(2j * np.pi * cell.cfo_sc * num.scs_hz * n / num.sample_rate)
        path_phases = []
        for antenna in range(spec.antennas):
            if spec.channel == "three_path":
                theta = channel_rng.uniform(0.0, 2.0 * np.pi, len(PATH_DELAYS))
                gains = np.exp(1j * theta) / np.sqrt(len(PATH_DELAYS))
                delays = [d * num.oversample for d in PATH_DELAYS]
                path_phases.append([float(t) for t in theta])
            else:
                gains = np.ones(1, dtype=complex)
                delays = [0]
            rx = np.zeros(spec.samples, dtype=complex)
            for gain, delay in zip(gains, delays):
                rx[delay:] += gain * tx[:spec.samples - delay]
            stream[antenna] += rx * rotation
        truth_cells.append({
            "nid": cell.nid,
            "power_db": cell.power_db,
            "cfo_sc": cell.cfo_sc,
            "delay": cell.delay,
            "f0_offset_hz": cell.f0_offset_hz,
            "ssb_indices": cell.ssb_indices,
            "path_phases": path_phases,
        })

    # noise, one subcarrier's power at unit RE power is the sample variance
    noise_var = 0.0
    if spec.snr_db is not None:
        noise_var = 10.0 ** (-spec.snr_db / 10.0)
        for antenna in range(spec.antennas):
            noise = noise_rng.standard_normal((2, spec.samples))
            stream[antenna] += np.sqrt(noise_var / 2.0) * (noise[0] + 1j * noise[1])

    # scaling and quantization
    reference_power = signal_power + noise_var
    scale = spec.level * FULL_SCALE / np.sqrt(reference_power) if reference_power > 0 else 1.0
    scaled = stream * scale
    parts = np.stack((np.round(scaled.real), np.round(scaled.imag)), axis=-1)
    saturated = int(np.count_nonzero((parts > SAMPLE_MAX) | (parts < SAMPLE_MIN)))
    quantized = np.clip(parts, SAMPLE_MIN, SAMPLE_MAX).astype(np.int16)

    truth = {
        "seed": seed,
        "scs_khz": num.scs_khz,
        "decimation": num.decimation,
        "sample_rate": num.sample_rate,
        "nfft": num.nfft,
        "cp": num.cp,
        "ssb_case": num.ssb_case,
        "lmax": num.lmax,
        "antennas": spec.antennas,
        "samples": spec.samples,
        "frame_start": spec.frame_start,
        "period_ms": spec.period_ms,
        "clock_drift": spec.clock_drift,
        "f0_hz": spec.f0_hz,
        "symbol_phase": spec.symbol_phase,
        "ssb_offset_hz": spec.ssb_offset_hz,
        "channel": spec.channel,
        "snr_db": spec.snr_db,
        "noise_var": noise_var,
        "level": spec.level,
        "scale": float(scale),
        "saturated": saturated,
        "cells": truth_cells,
        "ssbs": truth_ssbs,
    }
    return quantized, truth
