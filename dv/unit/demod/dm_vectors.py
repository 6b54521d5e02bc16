#!/usr/bin/env python3
"""Write SSB demodulator test cases with their bit-exact expectation.

usage: dm_vectors.py OUT_FILE ANTENNAS CASE_SET
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "fine_sync"))

sys.path.insert(0, str(HERE.parents[1] / "py"))

import ssb_cases  # noqa: E402
from ffmodel import demod as reference  # noqa: E402

CFO_UNIT = 4096
PSS_INVARIANT = 127


def case_list(case_set, rng):
    base = {"cfo": 0.0, "channel": "none", "snr": None, "advance": 4, "kill": 0, "spread": 1,
            "symbol_phase": True, "scs": 15, "invariant": False}
    cases = [
        ("aligned noiseless PSS, metric invariant", {"invariant": True, "scs": 30}),
        ("kill in mid-frame", {"cfo": 0.6, "kill": 260, "scs": 240}),
        ("cfo +0.25 with carrier phase", {"cfo": 0.25, "scs": 30}),
        ("cfo -1.25, three paths", {"cfo": -1.25, "channel": "three_path", "snr": 20.0, "scs": 120}),
        ("cfo +1.25, no carrier phase, advance 0", {"cfo": 1.25, "symbol_phase": False, "advance": 0}),
        ("cfo -0.25, advance 31 limited to 18", {"cfo": -0.25, "advance": 31, "scs": 240}),
        ("three paths at 0 dB, exponent spread 3", {"cfo": float(rng.uniform(-1.25, 1.25)),
                                                   "channel": "three_path", "snr": 0.0, "spread": 3,
                                                   "scs": 120}),
        ("kill after the reads", {"cfo": -0.7, "kill": 520, "scs": 15}),
        ("random offset at 6 dB", {"cfo": float(rng.uniform(-1.25, 1.25)), "snr": 6.0, "scs": 30}),
    ]
    if case_set == "short":
        cases = cases[:3]
    return [(name, {**base, **params}) for name, params in cases]


def main():
    out_path = pathlib.Path(sys.argv[1])
    antennas = int(sys.argv[2])
    case_set = sys.argv[3]
    rng = np.random.default_rng(31337 + antennas)
    cases = case_list(case_set, rng)
    lines = [f"{len(cases)}"]
    for number, (name, p) in enumerate(cases):
        nid = int(rng.integers(0, 1008))
        pss_start = 3000 + int(rng.integers(0, 5000))
        half = 16
        window_first = pss_start - 18 - half
        window_last = pss_start + 1077 + half
        first = (window_first & ~7) - 8
        length = ((window_last | 7) + 9) - first
        f0 = int(rng.integers(-2000, 2000)) * 15000 + int(rng.integers(0, 15)) * 1000
        signal, _ = ssb_cases.ssb_signal(rng, nid, pss_start, first, length, antennas,
                                         cfo_sc=p["cfo"], channel=p["channel"], snr_db=p["snr"],
                                         f0_hz=f0, scs_khz=p["scs"], symbol_phase=p["symbol_phase"])
        x_re, x_im, exp = ssb_cases.to_ring(rng, signal, first, exp_spread=p["spread"])
        symbol_phase = ssb_cases.symbol_phase_step(f0, p["scs"]) if p["symbol_phase"] else 0
        cfo = int(round(p["cfo"] * CFO_UNIT))
        sync = {"fine_timing": pss_start, "cfo": cfo, "nid2": nid % 3}
        expect = reference.demod(x_re, x_im, exp, first, sync, p["advance"], symbol_phase, antennas)
        expect = {**expect, "written": np.asarray(expect["written"]), "rebuf_re": np.asarray(expect["rebuf_re"]),
                  "rebuf_im": np.asarray(expect["rebuf_im"])}
        if p["invariant"]:
            assert expect["pss_metric"] == PSS_INVARIANT, expect["pss_metric"]
        slot = (number * 3) % 8
        words = np.nonzero(expect["written"])[0]
        print(f"case {number} ({name}): re_exp {expect['re_exp']} metric {expect['pss_metric']} "
              f"shifts {expect['shifts']} rssi {expect['rssi_energy']}")
        lines.append(" ".join(str(v) for v in (
            p["kill"], slot, nid % 3, window_first, window_last, pss_start, cfo, p["advance"], symbol_phase,
            int(p["invariant"]), expect["re_exp"], expect["pss_metric"], expect["rssi_energy"],
            expect["rssi_exp"], first, length, len(words))))
        for n in range(length):
            row = [int(exp[n])]
            for a in range(2):
                if a < antennas:
                    row += [int(x_re[a, n]), int(x_im[a, n])]
                else:
                    row += [0, 0]
            lines.append(" ".join(str(v) for v in row))
        for w in words:
            row = [int(w)]
            for e in range(8):
                row += [int(expect["rebuf_re"][w, e]), int(expect["rebuf_im"][w, e])]
            lines.append(" ".join(str(v) for v in row))
    out_path.parent.mkdir(parents=True, exist_ok=True)
    out_path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
