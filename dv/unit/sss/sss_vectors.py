#!/usr/bin/env python3
"""Write the SSS detector unit-test cases with their expected results."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "py"))
import re_stim  # noqa: E402
from ffmodel.sss import sss_detect  # noqa: E402

THR = 0x0C00
END_NONE, END_FAIL, END_KILL = 0, 1, 2


def cases(rng):
    """(cells, snr, channel, exclude_nid1, known_nid, thr, kill_at, candidate nid2)."""
    out = []
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid}], None, "flat", -1, -1, THR, 0, nid % 3))
    for snr in (10.0, 0.0, -3.0, -3.0, -6.0):
        nid = int(rng.integers(0, 1008))
        out.append(([{"nid": nid}], snr, "three_path", -1, -1, THR, 0, nid % 3))
    # noise only and a high threshold both end as identity failures
    out.append(([], 0.0, "three_path", -1, -1, THR, 0, 1))
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid}], 0.0, "three_path", -1, -1, 0x7F00, 0, nid % 3))
    # two cells of one N_ID2 3 dB apart, then the stronger one excluded
    strong = int(rng.integers(0, 336)) * 3 + 2
    weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
    pair = [{"nid": strong}, {"nid": weak, "power_db": -3.0}]
    out.append((pair, 10.0, "three_path", -1, -1, THR, 0, 2))
    out.append((pair, 10.0, "three_path", strong // 3, -1, THR, 0, 2))
    # tracking of the weaker cell, then of a cell that is not there
    out.append((pair, 10.0, "three_path", -1, strong, THR, 0, 2))
    absent = (weak + 3 * 17) % 1008
    out.append((pair, 10.0, "three_path", -1, absent, THR, 0, 2))
    # a kill in the middle, then an ordinary candidate
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid}], 5.0, "three_path", -1, -1, THR, 700, nid % 3))
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid}], 5.0, "three_path", -1, -1, THR, 0, nid % 3))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    all_cases = cases(rng)
    for number, (cells, snr, kind, exclude, known, thr, kill_at, nid2) in enumerate(all_cases):
        rx, _ = re_stim.received(rng, cells, snr, 2, kind)
        re, im = re_stim.rebuf_words(rx, nid2, rng=rng)
        expect = sss_detect(re, im, nid2, exclude, known, thr, args.antennas)
        if kill_at:
            end = END_KILL
        else:
            end = END_FAIL if expect["fail"] else END_NONE
        slot = number % 8
        rebuf = number % 3
        lines.append(" ".join(str(v) for v in (
            slot, rebuf, nid2, int(exclude >= 0), max(exclude, 0), int(known >= 0), max(known, 0),
            thr, kill_at, end, expect["nid"], expect["sss_metric"], expect["second_nid1"],
            expect["second_metric"], expect["second_valid"])))
        for w in range(256):
            lines.append(" ".join(f"{int(re[w][e])} {int(im[w][e])}" for e in range(8)))
        print(f"case {number}: end {end} nid {expect['nid']} metric {expect['sss_metric']} "
              f"second {expect['second_nid1']} {expect['second_metric']} shift {expect['shift']}")
    with open(os.path.join(args.out), "w", encoding="ascii") as handle:
        handle.write(f"{len(all_cases)}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
