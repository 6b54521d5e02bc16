#!/usr/bin/env python3
"""Write the DMRS detector unit-test cases with their expected results."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "sss"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "py"))
import re_stim  # noqa: E402
from ffmodel.dmrs import dmrs_detect  # noqa: E402

THR = 0x0C00
END_RESULT, END_FAIL, END_KILL = 0, 1, 2
LMAX_CODE = {4: 0, 8: 1, 64: 2}


def cases(rng):
    """(cells, snr, channel, cfo, lmax, known index or -1, thr, kill_at, peak)."""
    out = []

    def cell(ibar):
        return [{"nid": int(rng.integers(0, 1008)), "ibar": ibar}]

    out.append((cell(int(rng.integers(0, 8))), None, "flat", 0.0, 8, -1, THR, 0, 20000))
    out.append((cell(int(rng.integers(0, 8))), 10.0, "three_path", 0.02, 8, -1, THR, 0, 20000))
    out.append((cell(int(rng.integers(0, 8))), 0.0, "three_path", -0.01, 64, -1, THR, 0, 3000))
    out.append((cell(int(rng.integers(0, 8))), -3.0, "three_path", 0.005, 8, -1, THR, 0, 20000))
    out.append(([], 0.0, "three_path", 0.0, 8, -1, THR, 0, 20000))
    out.append((cell(3), 0.0, "three_path", 0.0, 8, -1, 0x7F00, 0, 20000))
    # tracking: the known index leaves two hypotheses for L_max 4, one otherwise
    out.append((cell(6), 5.0, "three_path", 0.0, 4, 2, THR, 0, 20000))
    out.append((cell(5), 5.0, "three_path", 0.0, 8, 13, THR, 0, 600))
    out.append((cell(int(rng.integers(0, 8))), 5.0, "three_path", 0.0, 8, -1, THR, 1000, 20000))
    out.append((cell(int(rng.integers(0, 8))), 5.0, "three_path", 0.0, 8, -1, THR, 300, 20000))
    out.append((cell(int(rng.integers(0, 8))), 20.0, "three_path", -0.03, 8, -1, THR, 0, 20000))
    # large drifts turn the full-drift rotator well away from 1, in SSS groups 2 and 1
    out.append(([{"nid": 1007, "ibar": 1}], 10.0, "three_path", 0.2, 8, -1, THR, 0, 20000))
    out.append(([{"nid": 338, "ibar": 4}], 3.0, "three_path", -0.15, 8, -1, THR, 0, 20000))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    all_cases = cases(rng)
    for number, (cells, snr, kind, cfo, lmax, known, thr, kill_at, peak) in enumerate(all_cases):
        nid = cells[0]["nid"] if cells else int(rng.integers(0, 1008))
        rx, _ = re_stim.received(rng, cells, snr, 2, kind, cfo_sc=cfo)
        re, im = re_stim.rebuf_words(rx, nid % 3, peak=peak, rng=rng)
        expect = dmrs_detect(re, im, nid, lmax, known, thr, args.antennas)
        if kill_at:
            end = END_KILL
        else:
            end = END_FAIL if expect["fail"] else END_RESULT
        # a failed detection has no result or soft bits to check
        reported = ("residual_cfo", "signal_power", "noise_power", "power_exp")
        fields = [0] * len(reported) if expect["fail"] else [expect[key] for key in reported]
        soft = [0] * 864 if expect["fail"] else expect["soft"]
        lines.append(" ".join(str(v) for v in (
            number % 8, number % 3, nid, LMAX_CODE[lmax], int(known >= 0), max(known, 0), thr, kill_at,
            end, expect["issb"], expect["dmrs_metric"], *fields)))
        lines.append(" ".join(str(v) for v in soft))
        for w in range(256):
            lines.append(" ".join(f"{int(re[w][e])} {int(im[w][e])}" for e in range(8)))
        print(f"case {number}: end {end} issb {expect['issb']} metric {expect['dmrs_metric']} "
              f"cfo {fields[0]} sigma {expect['sigma']}")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(all_cases)}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
