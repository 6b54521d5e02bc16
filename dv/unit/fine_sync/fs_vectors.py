#!/usr/bin/env python3
"""Write fine sync test cases with their bit-exact expectation.

usage: fs_vectors.py OUT_FILE ANTENNAS CASE_SET
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

import ssb_cases  # noqa: E402
from ffmodel import fine_sync as reference  # noqa: E402

SCS = (15, 30, 120, 240)
CFO_UNIT = 4096
ADVANCE = 4
CP_MARGIN = 18 - 12


def hypothesis(cfo_sc):
    """Nearest PSS search hypothesis, half-subcarrier steps within +-1."""
    return max(-2, min(2, int(np.floor(cfo_sc * 2 + 0.5)))) / 2


def case_list(case_set, rng):
    """(name, parameters) of every case; the first ones also run in Icarus."""
    base = {"cfo": 0.0, "channel": "none", "snr": None, "half": 16, "frac": 128, "offset": 1,
            "qmin": 1024, "kill": 0, "ssb": True, "spread": 1, "symbol_phase": True}
    cases = [
        ("cfo +0.25", {"cfo": 0.25}),
        ("cfo -1.25, three paths", {"cfo": -1.25, "channel": "three_path", "snr": 20.0}),
        ("kill in mid-search", {"cfo": 0.6, "kill": 230}),
        ("noise only, frequency failure", {"ssb": False, "snr": 0.0, "qmin": 2048}),
        ("cfo -0.25, no carrier phase", {"cfo": -0.25, "symbol_phase": False, "offset": -3}),
        ("cfo +1.25", {"cfo": 1.25, "offset": 2}),
        ("cfo 0, half range 0", {"cfo": 0.0, "half": 0, "offset": 0}),
        ("three paths, half range 63", {"cfo": float(rng.uniform(-1.25, 1.25)), "channel": "three_path",
                                        "half": 63, "offset": -5, "snr": 10.0}),
        ("three paths at 0 dB", {"cfo": float(rng.uniform(-1.25, 1.25)), "channel": "three_path",
                                 "snr": 0.0}),
        ("fraction 0", {"cfo": -0.9, "frac": 0, "snr": 5.0}),
        ("fraction 255, exponent spread 3", {"cfo": 0.4, "frac": 255, "spread": 3}),
        ("kill while the CP pass runs", {"cfo": -0.3, "kill": 480}),
        ("quality threshold above the PSS", {"cfo": 0.1, "qmin": 65535}),
        ("random offset at 3 dB", {"cfo": float(rng.uniform(-1.25, 1.25)), "snr": 3.0,
                                   "channel": "three_path", "half": 24, "offset": 7}),
        ("first two paths cancelling", {"cfo": 0.3, "channel": "three_path_cancel", "snr": 20.0,
                                        "offset": 6}),
        ("first two paths cancelling, fraction 0", {"cfo": -0.7, "channel": "three_path_cancel",
                                                    "snr": 10.0, "frac": 0, "offset": -4}),
    ]
    if case_set == "short":
        cases = cases[:4]
    return [(name, {**base, **params}) for name, params in cases]


def main():
    out_path = pathlib.Path(sys.argv[1])
    antennas = int(sys.argv[2])
    case_set = sys.argv[3]
    rng = np.random.default_rng(20240 + antennas)
    lines = []
    cases = case_list(case_set, rng)
    lines.append(f"{len(cases)}")
    for number, (name, p) in enumerate(cases):
        scs = SCS[number % len(SCS)]
        nid = int(rng.integers(0, 1008))
        pss_start = 3000 + int(rng.integers(0, 5000))
        coarse = pss_start + p["offset"]
        half = p["half"]
        window_first = coarse - 18 - half
        window_last = coarse + 1077 + half
        first = (window_first & ~7) - 8
        length = ((window_last | 7) + 9) - first
        f0 = int(rng.integers(-20, 20)) * scs * 1000 * 12 + int(rng.integers(0, 1000)) * 1000
        if p["ssb"]:
            signal, _ = ssb_cases.ssb_signal(rng, nid, pss_start, first, length, antennas,
                                             cfo_sc=p["cfo"], channel=p["channel"], snr_db=p["snr"],
                                             f0_hz=f0, scs_khz=scs, symbol_phase=p["symbol_phase"])
        else:
            signal = (rng.standard_normal((antennas, length)) + 1j * rng.standard_normal((antennas, length))) / np.sqrt(2)
        x_re, x_im, exp = ssb_cases.to_ring(rng, signal, first, exp_spread=p["spread"])
        coarse_cfo = int(round(hypothesis(p["cfo"]) * CFO_UNIT))
        cand = {"coarse_timing": coarse, "coarse_cfo": coarse_cfo, "nid2": nid % 3,
                "window_first": window_first, "window_last": window_last}
        thr = {"half_range": half, "peak_fraction": p["frac"], "quality_min": p["qmin"]}
        expect = reference.fine_sync(x_re, x_im, exp, first, cand, thr)
        if p["ssb"] and p["snr"] is None and p["channel"] == "none":
            # independent sanity on clean signals: exact timing, offset within 1% of a subcarrier
            assert expect["fine_timing"] == pss_start, (name, expect["fine_timing"], pss_start)
            assert abs(expect["cfo"] - p["cfo"] * CFO_UNIT) < 0.01 * CFO_UNIT, (name, expect["cfo"])
        if p["channel"] != "none" and p["snr"] is not None and p["snr"] >= 10.0:
            # the FFT window must start within the cyclic prefix left by the 12-sample path
            late = expect["fine_timing"] - ADVANCE - pss_start
            assert -CP_MARGIN <= late <= 0, (name, late)
        slot = number % 8
        print(f"case {number} ({name}, {scs} kHz): timing {expect['fine_timing'] - pss_start:+d} "
              f"cfo {expect['cfo'] / CFO_UNIT:+.4f} (true {p['cfo']:+.4f}) quality {expect['pss_quality']} "
              f"fail {expect['freq_fail']}")
        if name.startswith("noise only"):
            assert expect["freq_fail"] == 1, "noise case must end as a frequency failure"
        lines.append(" ".join(str(v) for v in (
            p["kill"], slot, nid % 3, window_first, window_last, coarse, coarse_cfo, half, p["frac"],
            p["qmin"], expect["freq_fail"], expect["fine_timing"], expect["cfo"], expect["pss_quality"],
            first, length)))
        for n in range(length):
            row = [int(exp[n])]
            for a in range(2):
                if a < antennas:
                    row += [int(x_re[a, n]), int(x_im[a, n])]
                else:
                    row += [0, 0]
            lines.append(" ".join(str(v) for v in row))
    out_path.parent.mkdir(parents=True, exist_ok=True)
    out_path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
