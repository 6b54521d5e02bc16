"""Self-check of the waveform generator against py3gpp and the TS 38.211 formulas."""

import argparse
import json
import os
import sys
from fractions import Fraction

import numpy as np
import py3gpp

from . import beats
from .frame import Numerology
from .waveform import generate

TC_PER_SECOND = 480_000 * 4096
KAPPA = 64


class CheckError(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise CheckError(message)


def base_wave(**changes):
    wave = {
        "scs_khz": 30,
        "decimation": 2,
        "antennas": 1,
        "samples": 40_000,
        "frame_start": -2_000,
        "period_ms": 5,
        "f0_hz": 3_600_012_345,
        "ssb_offset_hz": 0.0,
        "channel": "none",
        "snr_db": None,
        "level": 0.25,
        "cells": [{"nid": 623, "ssb_indices": [0, 1, 2]}],
    }
    wave.update(changes)
    return wave


def reference_pss(nid):
    """d_PSS of TS 38.211 7.4.2.2.1, written out independently of py3gpp."""
    x = [0, 1, 1, 0, 1, 1, 1]
    for i in range(127 - 7):
        x.append((x[i + 4] + x[i]) % 2)
    return np.array([1 - 2 * x[(n + 43 * (nid % 3)) % 127] for n in range(127)])


def useful_start_tc(mu, symbol):
    """Useful-part start of a half-frame symbol in units of Tc, from TS 38.211 5.3.1."""
    per_subframe = 14 << mu
    useful = 2048 * KAPPA >> mu
    time = 0
    for previous in range(symbol):
        local = previous % per_subframe
        cp = (144 * KAPPA >> mu) + (16 * KAPPA if local in (0, 7 << mu) else 0)
        time += cp + useful
    local = symbol % per_subframe
    return time + (144 * KAPPA >> mu) + (16 * KAPPA if local in (0, 7 << mu) else 0)


def demodulate(stream, truth, ssb, symbol, offset_hz=0.0):
    """Subcarriers 0 to 239 of one SSB symbol, in units of the generator's RE amplitude."""
    nfft = truth["nfft"]
    cp = truth["cp"]
    start = ssb["pss_start"] + symbol * (nfft + cp)
    n = np.arange(start, start + nfft)
    x = stream[start:start + nfft] * np.exp(-2j * np.pi * offset_hz * n / truth["sample_rate"])
    spectrum = np.fft.fft(x) / np.sqrt(nfft) / truth["scale"]
    return spectrum[(np.arange(240) - 120) % nfft]


def as_complex(quantized, antenna=0):
    return quantized[antenna, :, 0].astype(float) + 1j * quantized[antenna, :, 1].astype(float)


def check_frame_timing():
    for scs, mu in ((15, 0), (30, 1), (120, 3), (240, 4)):
        for decimation in (0, 2):
            num = Numerology(scs, decimation)
            tc_per_sample = Fraction(TC_PER_SECOND, num.sample_rate)
            for symbol in range(num.symbols_per_half_frame):
                expected = Fraction(useful_start_tc(mu, symbol)) / tc_per_sample
                expect(expected.denominator == 1 and num.useful_start(symbol) == expected,
                       f"useful start of symbol {symbol} at {scs} kHz")
    case_a = Numerology(15, 0, "A", 8)
    expect(case_a.ssb_first_symbols == [2, 8, 16, 22, 30, 36, 44, 50], "case A first symbols")
    expect(case_a.pss_offset(1) - case_a.pss_offset(0) == 6 * 274 + 2, "long CP between SSB 0 and 1")


def check_sequences_and_mapping(out):
    wave = base_wave(ssb_offset_hz=2 * 30_000.0, symbol_phase=False)
    quantized, truth = generate(wave, 5)
    stream = as_complex(quantized)
    expect(truth["saturated"] == 0, "unexpected saturation")
    nid = 623
    ssbs = [s for s in truth["ssbs"] if s["complete"]]
    expect(len(ssbs) == 3, "complete SSB count")
    for ssb in ssbs:
        grid = np.array([demodulate(stream, truth, ssb, s, wave["ssb_offset_hz"]) for s in range(4)])
        pss = grid[0, 56:183]
        expect(np.max(np.abs(pss - reference_pss(nid))) < 0.02, "PSS against TS 38.211 formula")
        expect(np.max(np.abs(pss - py3gpp.nrPSS(nid))) < 0.02, "PSS against nrPSS")
        expect(abs(np.vdot(py3gpp.nrPSS(nid), pss).real - 127.0) < 1.0, "PSS correlation not 127")
        expect(np.max(np.abs(grid[2, 56:183] - py3gpp.nrSSS(nid))) < 0.02, "SSS against nrSSS")
        v = nid % 4
        dmrs_k = [np.arange(v, 240, 4), np.concatenate((np.arange(v, 48, 4), np.arange(192 + v, 240, 4))),
                  np.arange(v, 240, 4)]
        dmrs = np.concatenate([grid[s + 1, dmrs_k[s]] for s in range(3)])
        expect(np.max(np.abs(dmrs - py3gpp.nrPBCHDMRS(nid, ssb["ibar"]))) < 0.02, "DMRS against nrPBCHDMRS")
        data = []
        for s, ranges in ((1, [range(240)]), (2, [range(48), range(192, 240)]), (3, [range(240)])):
            for r in ranges:
                data.extend(grid[s, k] for k in r if k % 4 != v)
        data = np.array(data)
        expect(len(data) == 432, "PBCH RE count")
        bits = np.stack(((data.real < 0), (data.imag < 0)), axis=1).astype(int).reshape(-1)
        expect(np.array_equal(bits, np.array(ssb["pbch_bits"])), "PBCH payload bits")
        expect(np.max(np.abs(np.abs(data) - 1.0)) < 0.02, "PBCH RE power")
        empty = np.concatenate((grid[0, :56], grid[0, 183:], grid[2, 48:56], grid[2, 183:192]))
        expect(np.max(np.abs(empty)) < 0.02, "unused REs not empty")

    # time-domain PSS replica peaks at the stated timing
    ssb = ssbs[0]
    nfft = truth["nfft"]
    spectrum = np.zeros(nfft, dtype=complex)
    spectrum[(np.arange(56, 183) - 120) % nfft] = reference_pss(nid)
    replica = np.fft.ifft(spectrum)
    n = np.arange(len(stream))
    shifted = stream * np.exp(-2j * np.pi * wave["ssb_offset_hz"] * n / truth["sample_rate"])
    low = max(ssb["pss_start"] - 200, 0)
    lags = np.array([abs(np.vdot(replica, shifted[t:t + nfft])) for t in range(low, low + 400)])
    expect(low + int(np.argmax(lags)) == ssb["pss_start"], "PSS correlation peak off the stated timing")

    # beat file round trip and bit layout
    path = os.path.join(out, "mapping_beats.hex")
    beats.write(path, quantized)
    expect(np.array_equal(beats.read(path, 1), quantized), "beat file round trip")
    two = np.stack((quantized[0], np.roll(quantized[0], 7, axis=0)))
    path2 = os.path.join(out, "mapping_beats2.hex")
    beats.write(path2, two)
    with open(path2, encoding="ascii") as handle:
        lines = handle.read().split()
    expect(len(lines) == quantized.shape[1] // 2 and all(len(line) == 32 for line in lines), "beat line width")
    for beat in (0, 1000, len(lines) - 1):
        value = int(lines[beat], 16)
        for antenna in range(2):
            for sample in range(2):
                word = (value >> (64 * antenna + 32 * sample)) & 0xFFFFFFFF
                i = word & 0xFFFF
                q = word >> 16
                i -= (i & 0x8000) << 1
                q -= (q & 0x8000) << 1
                expect(i == two[antenna, 2 * beat + sample, 0] and q == two[antenna, 2 * beat + sample, 1],
                       f"beat {beat} antenna {antenna} sample {sample} layout")


def check_symbol_phase():
    # the second cell sits three subcarriers above f0, as on another raster point
    for f0_offset in (0, 90_000):
        cells = [{"nid": 623, "ssb_indices": [0, 1, 2], "f0_offset_hz": f0_offset}]
        wave = base_wave(decimation=1, ssb_offset_hz=-1_234.5, cells=cells)
        plain, truth_plain = generate(dict(wave, symbol_phase=False), 9)
        rotated, truth = generate(dict(wave, symbol_phase=True), 9)
        expect(truth["scale"] == truth_plain["scale"], "scale changed with the phase switch")
        reference = as_complex(plain)
        stream = as_complex(rotated)
        f0 = Fraction(wave["f0_hz"] + f0_offset)
        centre = wave["ssb_offset_hz"] + f0_offset
        num = Numerology(30, 1)
        tc_per_sample = Fraction(TC_PER_SECOND, num.sample_rate)
        for ssb in (s for s in truth["ssbs"] if s["complete"]):
            pss = demodulate(reference, truth_plain, ssb, 0, centre)[56:183]
            expect(abs(np.vdot(py3gpp.nrPSS(623), pss).real - 127.0) < 1.0,
                   f"PSS not found at {centre} Hz from the stream centre")
            half_frame_start = wave["frame_start"] + ssb["half_frame"] * num.half_frame
            first = num.ssb_first_symbols[ssb["ssb_index"]]
            for s in range(4):
                tc = useful_start_tc(1, first + s) + half_frame_start * tc_per_sample
                cycles = -(f0 * tc / TC_PER_SECOND)
                expected = float(cycles - (cycles.numerator // cycles.denominator))
                a = demodulate(stream, truth, ssb, s, centre)
                b = demodulate(reference, truth_plain, ssb, s, centre)
                mask = np.abs(b) > 0.5
                measured = np.angle(np.vdot(b[mask], a[mask])) / (2 * np.pi)
                error = (measured - expected + 0.5) % 1.0 - 0.5
                expect(abs(error) < 1e-3, f"symbol phase of symbol {s} with the SSB {f0_offset} Hz above f0: "
                       f"{measured:.4f} against {expected:.4f}")
        different = any(abs(s["symbol_phase_cycles"][1] - s["symbol_phase_cycles"][0]) > 1e-3
                        for s in truth["ssbs"])
        expect(different, "per-symbol phase does not vary for this f0")


def check_cfo():
    for cfo in (0.25, -1.25, 0.6):
        wave = base_wave(cells=[{"nid": 5, "ssb_indices": [0], "cfo_sc": cfo}], symbol_phase=False)
        quantized, truth = generate(wave, 2)
        stream = as_complex(quantized)
        nfft, cp = truth["nfft"], truth["cp"]
        ssb = next(s for s in truth["ssbs"] if s["complete"])
        total = 0j
        for s in range(4):
            begin = ssb["pss_start"] + s * (nfft + cp) - cp
            total += np.vdot(stream[begin:begin + cp], stream[begin + nfft:begin + nfft + cp])
        measured = np.angle(total) / (2 * np.pi)
        wrapped = (cfo + 0.5) % 1.0 - 0.5
        expect(abs(measured - wrapped) < 0.01, f"CFO {cfo}: CP correlation gives {measured:.4f}")


def check_noise():
    for snr in (0.0, -6.0, 10.0):
        wave = base_wave(cells=[], snr_db=snr, samples=400_000, antennas=2, decimation=0)
        quantized, truth = generate(wave, 11)
        nfft = truth["nfft"]
        powers = []
        for antenna in range(2):
            x = as_complex(quantized, antenna)[: (len(quantized[0]) // nfft) * nfft].reshape(-1, nfft)
            spectrum = np.fft.fft(x, axis=1) / np.sqrt(nfft) / truth["scale"]
            powers.append(np.mean(np.abs(spectrum) ** 2))
        measured = -10 * np.log10(np.mean(powers))
        expect(abs(measured - snr) < 0.1, f"noise-only SNR {snr} dB measured {measured:.2f} dB")
        a = as_complex(quantized, 0)
        b = as_complex(quantized, 1)
        rho = abs(np.vdot(a, b)) / np.sqrt(np.vdot(a, a).real * np.vdot(b, b).real)
        expect(rho < 0.01, "antenna noise correlated")
        level = np.sqrt(np.mean(np.abs(a) ** 2)) / 32768
        expect(abs(level / wave["level"] - 1) < 0.02, "level of full scale")


def check_clock_drift():
    drift = -7.3
    wave = base_wave(decimation=0, samples=130_000, frame_start=-1_000, symbol_phase=False,
                     cells=[{"nid": 77, "ssb_indices": [0, 3]}])
    plain, truth_plain = generate(wave, 6)
    drifted, truth = generate(dict(wave, clock_drift=drift), 6)
    reference = as_complex(plain)
    stream = as_complex(drifted)
    period = Fraction(truth["sample_rate"] * wave["period_ms"], 1000)
    nfft = truth["nfft"]
    subcarriers = np.arange(240) - 120
    pairs = [(a, b) for a, b in zip(truth_plain["ssbs"], truth["ssbs"]) if a["complete"] and b["complete"]]
    expect(len(pairs) >= 6, "too few SSBs for the drift check")
    for a, b in pairs:
        expected = drift * a["pss_start"] / float(period)
        expect(b["pss_start"] - a["pss_start"] == int(np.floor(expected + 0.5)),
               f"SSB at {a['pss_start']} placed at {b['pss_start']}, drift {expected:.3f}")
        for s in range(4):
            x = demodulate(stream, truth, b, s)
            y = demodulate(reference, truth_plain, a, s)
            mask = np.abs(y) > 0.5
            slope = np.polyfit(subcarriers[mask], np.angle(x[mask] / y[mask]), 1)[0]
            measured = b["pss_start"] - a["pss_start"] - slope * nfft / (2 * np.pi)
            expect(abs(measured - expected) < 0.01,
                   f"SSB at {a['pss_start']} symbol {s} delayed by {measured:.4f}, expected {expected:.4f}")
    moved = pairs[-1][1]["pss_start"] - pairs[-1][0]["pss_start"]
    expect(moved <= -14, f"the last SSB moved by {moved} samples over three periods")


def check_channel_and_saturation():
    wave = base_wave(channel="three_path", antennas=2, level=4.0)
    quantized, truth = generate(wave, 4)
    expect(truth["saturated"] > 0, "saturation not counted")
    parts = quantized.reshape(-1)
    expect(np.count_nonzero((parts == 32767) | (parts == -32768)) >= truth["saturated"], "saturation not clipped")
    phases = truth["cells"][0]["path_phases"]
    expect(len(phases) == 2 and all(len(p) == 3 for p in phases), "three paths per antenna")
    expect(abs(phases[0][0] - phases[1][0]) > 1e-6, "antenna channels identical")


CHECKS = [
    ("frame timing", lambda out: check_frame_timing()),
    ("sequences and mapping", check_sequences_and_mapping),
    ("symbol phase", lambda out: check_symbol_phase()),
    ("frequency offset", lambda out: check_cfo()),
    ("noise", lambda out: check_noise()),
    ("clock drift", lambda out: check_clock_drift()),
    ("channel and saturation", lambda out: check_channel_and_saturation()),
]


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ffwave.selfcheck")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    failures = []
    for name, check in CHECKS:
        try:
            check(args.out)
            print(f"{name}: ok")
        except Exception as error:  # a crash is a failure, never a skip
            print(f"{name}: {type(error).__name__}: {error}")
            failures.append(name)
    with open(os.path.join(args.out, "selfcheck.json"), "w", encoding="utf-8") as handle:
        json.dump({"failed": failures}, handle)
    if failures:
        print("TEST FAILED " + ", ".join(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
