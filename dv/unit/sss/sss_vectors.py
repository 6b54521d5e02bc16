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
from ffmodel import sss as sss_model  # noqa: E402

THR = 0x0C00
FRACTION = 0x80
END_NONE, END_FAIL, END_KILL = 0, 1, 2
# timing tolerance of the fine sync section at the reset advance of 4
EARLY, LATE = 14, 4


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
    # the retry of a shared entry: the weaker cell away from the fine timing, inside and outside
    # the fine-sync half range, ahead of it and at both ends of the lag range
    for delay in (20, 6, -37, 64, -64, 45):
        strong = int(rng.integers(0, 336)) * 3 + 1
        weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
        pair = [{"nid": strong}, {"nid": weak, "power_db": -3.0, "delay": delay}]
        out.append((pair, None, "flat", strong // 3, -1, THR, 0, 1))
    # the same with noise and three paths, a kill in the timing stage, and one after it
    strong = int(rng.integers(0, 336)) * 3
    weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
    pair = [{"nid": strong}, {"nid": weak, "power_db": -3.0, "delay": -20}]
    out.append((pair, 15.0, "three_path", strong // 3, -1, THR, 0, 0))
    pair = [{"nid": strong}, {"nid": weak, "power_db": -3.0, "delay": 30}]
    out.append((pair, None, "flat", strong // 3, -1, THR, 1800, 0))
    out.append((pair, None, "flat", strong // 3, -1, THR, 0, 0))
    return out


def lag_range(cells, snr, kind, expect, nid2, exclude, known):
    """Expected range of the cell timing lag, from the rule of the SSS detector section."""
    if exclude < 0 or known >= 0 or expect["fail"]:
        return 0, 0
    reported = [c for c in cells if c["nid"] == expect["nid"]]
    if not reported:
        return -64, 64
    delay = reported[0].get("delay", 0)
    if snr is None and kind == "flat":
        # a lone path at the delay: S(delay) >= L_max >= T, and the spans ending two or more
        # lags ahead of it hold sidelobes near 0.05 of L_max, below any threshold of 0.5
        return delay - 1, delay
    return delay - EARLY, delay + LATE


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    all_cases = cases(rng)
    timing = getattr(sss_model, "sss_timing", None)
    for number, (cells, snr, kind, exclude, known, thr, kill_at, nid2) in enumerate(all_cases):
        rx, _ = re_stim.received(rng, cells, snr, 2, kind)
        re, im = re_stim.rebuf_words(rx, nid2, rng=rng)
        expect = sss_model.sss_detect(re, im, nid2, exclude, known, thr, args.antennas)
        if kill_at:
            end = END_KILL
        else:
            end = END_FAIL if expect["fail"] else END_NONE
        slot = number % 8
        rebuf = number % 3
        fine_timing = int(rng.integers(0, 1 << 32))
        measured = int(exclude >= 0 and known < 0 and not expect["fail"])
        low, high = lag_range(cells, snr, kind, expect, nid2, exclude, known)
        if measured and timing is not None:
            low = high = timing(re, im, expect["nid"], FRACTION, args.antennas)["lag"]
        lines.append(" ".join(str(v) for v in (
            slot, rebuf, nid2, int(exclude >= 0), max(exclude, 0), int(known >= 0), max(known, 0),
            thr, kill_at, end, expect["nid"], expect["sss_metric"], expect["second_nid1"],
            expect["second_metric"], expect["second_valid"], fine_timing, FRACTION, measured,
            low, high)))
        for w in range(256):
            lines.append(" ".join(f"{int(re[w][e])} {int(im[w][e])}" for e in range(8)))
        print(f"case {number}: end {end} nid {expect['nid']} metric {expect['sss_metric']} "
              f"second {expect['second_nid1']} {expect['second_metric']} shift {expect['shift']}"
              + (f" lag {low} to {high}" if measured else ""))
    with open(os.path.join(args.out), "w", encoding="ascii") as handle:
        handle.write(f"{len(all_cases)}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
