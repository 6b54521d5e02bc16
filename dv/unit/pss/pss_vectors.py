#!/usr/bin/env python3
"""Write PSS search test cases with the expectation of the reference model.

usage: pss_vectors.py OUT_FILE ANTENNAS CASE_SET

The signals are SSBs from py3gpp at the SSB rate, passed through the ingress
model (no decimation stage) to get search-rate samples with block exponents
and clip depths. The expected beats come from ffmodel.pss. The log lists the
model's peak for every case beside the known timing and offset, and the
testbench checks the same on the RTL output.
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "fine_sync"))
sys.path.insert(0, str(HERE.parents[1] / "py"))

import ssb_cases  # noqa: E402
from ffmodel import ingress, pss  # noqa: E402

LEVEL = 3000.0
SSB_BLOCK = 256
SEARCH_BLOCK = 128
MASK32 = 0xFFFF_FFFF
PERIOD = {30: 96, 240: 12}
READY_ALWAYS = 0
READY_RANDOM = 1
READY_HOLD = 2
READY_SLOW = 3
HOLD_CYCLES = 12000
# SSB-rate index of the first generated sample, so that the PSS starts just
# below the SSB-rate wrap in one case and just above both wraps in the other
BELOW_SSB_WRAP = (1 << 32) - 3 * SSB_BLOCK
BELOW_SEARCH_WRAP = (1 << 33) - 2 * SSB_BLOCK


def hyp_mask(cfo):
    """Hypotheses within a quarter subcarrier of the offset."""
    mask = 0
    for hyp in range(pss.NUM_HYP):
        if abs((hyp - pss.CENTER_HYP) / 2.0 - cfo) <= 0.25 + 1e-9:
            mask |= 1 << hyp
    return mask


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def search_samples(signal, antennas, base):
    """Ingress model at the SSB rate from SSB-rate index base: list of (k, exp, mantissa, clip)."""
    length = signal.shape[1]
    samples = np.zeros((antennas, length, 2), dtype=np.int64)
    scaled = signal * LEVEL
    samples[:, :, 0] = np.clip(np.round(scaled.real), -32768, 32767)
    samples[:, :, 1] = np.clip(np.round(scaled.imag), -32768, 32767)
    out = ingress.ingress(samples, base, 0, 0, 0, 1, antennas)
    return out["search"]


def case_list(case_set):
    base = {"scs": 240, "cfo": 0.0, "snr": 12.0, "blocks": 6, "ready": READY_ALWAYS, "busy": 0,
            "reset": 0, "budget": 0, "cells": 1, "noise": False, "gaps": (), "skips": (), "base": 0,
            "clipped": False, "depth": 0, "gain_db": 0.0, "step_db": 0.0}
    cases = [
        ("240kHz_cfo0_budget", {"blocks": 10, "budget": 1}),
        ("240kHz_cfo0_demod_busy", {"blocks": 8, "busy": 1, "budget": 1}),
        ("30kHz_cfo+0.25", {"scs": 30, "cfo": 0.25, "blocks": 3}),
        ("30kHz_cfo-0.25_noiseless", {"scs": 30, "cfo": -0.25, "snr": None, "blocks": 3,
                                      "clipped": True}),
        ("240kHz_cfo+0.5", {"cfo": 0.5}),
        ("240kHz_cfo-0.5", {"cfo": -0.5}),
        ("240kHz_cfo+1.25", {"cfo": 1.25}),
        ("240kHz_cfo-1.25", {"cfo": -1.25}),
        ("240kHz_noise_only", {"noise": True}),
        ("240kHz_two_cells_3dB", {"cells": 2, "snr": 20.0, "clipped": True}),
        ("240kHz_random_ready", {"cfo": 0.8, "ready": READY_RANDOM}),
        ("240kHz_slow_consumer", {"cfo": -0.6, "ready": READY_SLOW}),
        ("240kHz_run_gaps", {"cfo": -0.9, "blocks": 7, "gaps": (520, 800)}),
        ("240kHz_index_jumps", {"cfo": 0.1, "blocks": 8, "skips": ((512, 768), (900, 910))}),
        ("240kHz_ssb_index_wrap", {"cfo": -0.3, "blocks": 6, "base": BELOW_SSB_WRAP}),
        ("240kHz_search_index_wrap", {"cfo": 0.4, "blocks": 6, "base": BELOW_SEARCH_WRAP}),
        ("240kHz_overflow", {"cfo": 0.3, "blocks": 16, "ready": READY_HOLD}),
        ("240kHz_reset", {"blocks": 6, "reset": 4000}),
        ("240kHz_after_reset", {"cfo": 0.5}),
        # the PSS after noise-only blocks overdrives the exponent of the noise
        ("240kHz_strong_after_quiet", {"cfo": 0.2, "snr": 30.0, "clipped": True, "depth": 3}),
        # noise rising by 18 dB from block to block, so both blocks of a frame clip
        ("240kHz_rising_noise", {"noise": True, "step_db": 18.0, "clipped": True}),
        # a noiseless cell 24 dB above the others after silence, clipped up to depth 7
        ("240kHz_deep_clip", {"cfo": 0.2, "snr": None, "gain_db": 24.0, "clipped": True, "depth": 7}),
    ]
    if case_set == "short":
        cases = [("240kHz_cfo+0.25_budget", {"cfo": 0.25, "blocks": 3, "budget": 1}),
                 ("240kHz_two_cells_3dB", {"cells": 2, "snr": 20.0, "blocks": 2, "clipped": True}),
                 ("240kHz_search_index_wrap", {"cfo": 0.4, "blocks": 3, "base": BELOW_SEARCH_WRAP})]
    return [(name, {**base, **params}) for name, params in cases]


def build_case(rng, p, antennas):
    """Search-rate runs, the known PSS starts and the N_ID2 checked."""
    search_blocks = p["blocks"] + 1
    length = max((search_blocks + 2) * SSB_BLOCK, 2600)
    base = p["base"]
    k_base = base >> 1
    nid = int(rng.integers(0, 1008))
    nid2 = nid % 3
    # PSS in the second processed block, at an odd SSB-rate index so one lag matches exactly
    k_peak = 2 * SEARCH_BLOCK + 20 + int(rng.integers(0, 80))
    n0 = 2 * k_peak - pss.SEARCH_DELAY
    starts = []
    if p["noise"]:
        signal = (rng.standard_normal((antennas, length)) + 1j * rng.standard_normal((antennas, length))) \
            / np.sqrt(2.0)
        # a cycle of four levels per SSB-rate block, the loudest near full scale
        steps = ((base + np.arange(length)) >> 8) % 4
        signal = signal * 10.0 ** ((steps - 3) * p["step_db"] / 20.0)
    else:
        signal, _ = ssb_cases.ssb_signal(rng, nid, base + n0, base, length, antennas, cfo_sc=p["cfo"],
                                         snr_db=p["snr"])
        starts.append(((base + n0) & MASK32, 0.0))
        if p["cells"] == 2:
            other = 3 * int(rng.integers(0, 336)) + nid2
            if other == nid:
                other = (other + 3) % 1008
            n1 = n0 + 12
            second, _ = ssb_cases.ssb_signal(rng, other, base + n1, base, length, antennas,
                                             cfo_sc=p["cfo"])
            signal = signal + second * 10.0 ** (-3.0 / 20.0)
            starts.append(((base + n1) & MASK32, 6.0))
    search = search_samples(signal * 10.0 ** (p["gain_db"] / 20.0), antennas, base)
    search = [s for s in search if (s[0] - k_base) & MASK32 < (search_blocks + 1) * SEARCH_BLOCK]
    runs = [[]]
    silent = {}
    skipped = 0
    for k, exp, mant, clip in search:
        relative = (k - k_base) & MASK32
        if any(first <= relative < last for first, last in p["skips"]):
            skipped += 1
            continue
        if relative in p["gaps"]:
            runs.append([])
        silent[k] = skipped
        skipped = 0
        runs[-1].append((k, exp, mant, clip))
    return runs, silent, nid2, starts


def evaluate(beats, nid2, starts, mask, name):
    """Peak of the model output beside the truth, for the log only."""
    best = None
    for beat in beats:
        if beat["nid2"] != nid2:
            continue
        for lane in range(8):
            value = beat["power"][lane] * 4.0 ** beat["exp"]
            lag = 8 * beat["group"] + lane
            if best is None or value > best[0]:
                best = (value, pss.lag_to_ssb(beat["index"], lag), beat["hyp"][lane])
    if best is None or not starts:
        print(f"{name}: no peak check")
        return
    n0 = starts[0][0]
    hyp_ok = bool(mask >> best[2] & 1)
    print(f"{name}: model peak at SSB index {best[1]} hypothesis {best[2]}, "
          f"PSS at {n0}, hypothesis {'allowed' if hyp_ok else 'NOT allowed'}")


def main():
    out_path = pathlib.Path(sys.argv[1])
    antennas = int(sys.argv[2])
    case_set = sys.argv[3]
    rng = np.random.default_rng(2024 + antennas)
    cases = case_list(case_set)
    lines = [f"{len(cases)}"]
    for name, p in cases:
        runs, silent, nid2, starts = build_case(rng, p, antennas)
        beats = pss.pss_search(runs, antennas)
        mask = hyp_mask(p["cfo"])
        evaluate(beats, nid2, starts, mask, name)
        # clip loss of the lag windows of every processed block, shown as its range
        losses = [loss for _, _, loss in pss.regions_of(beats)]
        depth = max((int(s[3]) for run in runs for s in run), default=0)
        lossy = sum(1 for beat in beats if any(beat["clip_loss"]))
        print(f"{name}: clip depth up to {depth}, {lossy} beats with a nonzero clip loss, "
              f"lowest and highest per block {[(int(d.min()), int(d.max())) for d in losses]}")
        if p["clipped"] and not any(d.max() > 0 and d.min() != d.max() for d in losses):
            sys.exit(f"{name}: no block whose lag windows hold different nonzero clip losses")
        if depth < p["depth"]:
            sys.exit(f"{name}: clip depth {depth}, the case needs {p['depth']}")
        samples = [(1 if (r > 0 and i == 0) else 0, s) for r, run in enumerate(runs) for i, s in enumerate(run)]
        # a skipped stretch keeps its time, so the stream is silent for as many sample periods
        checks = [] if p["reset"] else [(nid2, signed32(n0), 1, mask, int(round(100 * rel)))
                                        for n0, rel in starts]
        lines.append(f"{name} {PERIOD[p['scs']]} {p['busy']} {p['ready']} {HOLD_CYCLES} {p['reset']} "
                     f"{p['budget']} {len(samples)} {len(beats)} {len(checks)}")
        for gap, (k, exp, mant, clip) in samples:
            values = [int(v) for v in mant.ravel()] + [0, 0] * (2 - antennas)
            lines.append(f"S {gap} {silent[k]} {k:08x} {exp} {int(clip)} "
                         + " ".join(str(v) for v in values))
        for beat in beats:
            lines.append(f"B {beat['index']:08x} {beat['nid2']} {beat['group']} {beat['exp']} "
                         + " ".join(str(v) for v in beat["clip_loss"]) + " "
                         + " ".join(f"{v:08x}" for v in beat["power"]) + " "
                         + " ".join(str(v) for v in beat["hyp"]))
        for check in checks:
            lines.append("C " + " ".join(str(v) for v in check))
        print(f"{name}: {len(samples)} samples in {len(runs)} runs, {len(beats)} beats")
    out_path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
