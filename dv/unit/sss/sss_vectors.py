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
# fields compared exactly, the others are checked as directed below
CHECK_METRIC, CHECK_SECOND_NID1, CHECK_SECOND_METRIC, CHECK_SECOND_VALID = 1, 2, 4, 8
CHECK_ALL = 15
# timing tolerance of the fine sync section at the reset advance of 4
EARLY, LATE = 14, 4
HALF_RANGE = 16


def cases(rng):
    """(cells, snr, channel, exclude_nid1, known_nid, thr, kill_at, candidate nid2, options).

    The options set the fine lag (``lag``), the half range (``half``) and a result port that
    stays stalled until the candidate's second metric is known (``hold``).
    """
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
    # the second metric of a pair 6 samples apart without noise, and its retry on three paths
    strong = int(rng.integers(0, 336)) * 3 + 1
    weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
    pair = [{"nid": strong}, {"nid": weak, "power_db": -3.0, "delay": 6}]
    out.append((pair, None, "flat", -1, -1, THR, 0, 1))
    out.append((pair, 12.0, "three_path", strong // 3, -1, THR, 0, 1))
    # a lone cell away from the fine timing, with its fine lag at either end of the half range, at a
    # half range of 0, and next to the end, all measured
    for lag, half, delay in ((-HALF_RANGE, HALF_RANGE, -8), (HALF_RANGE, HALF_RANGE, 5), (0, 0, 3),
                             (1 - HALF_RANGE, HALF_RANGE, -5)):
        nid = int(rng.integers(0, 1008))
        out.append(([{"nid": nid, "delay": delay}], 10.0, "three_path", -1, -1, THR, 0, nid % 3,
                    {"lag": lag, "half": half}))
    # the second metric known before the decision, with the result port stalled: a lone cell at
    # the end of the half range, a pair, and a lone cell inside the range
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid, "delay": -6}], 10.0, "three_path", -1, -1, THR, 0, nid % 3,
                {"lag": -HALF_RANGE, "hold": 1}))
    strong = int(rng.integers(0, 336)) * 3 + 2
    weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
    pair = [{"nid": strong, "delay": 3}, {"nid": weak, "power_db": -3.0, "delay": 20}]
    out.append((pair, None, "flat", -1, -1, THR, 0, 2, {"hold": 1}))
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid, "delay": 7}], 10.0, "three_path", -1, -1, THR, 0, nid % 3, {"hold": 1}))
    # a kill in the timing stage of a first candidate, then one after it
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid, "delay": 4}], 10.0, "three_path", -1, -1, THR, 1700, nid % 3, {"lag": HALF_RANGE}))
    out.append(([{"nid": nid, "delay": 4}], 10.0, "three_path", -1, -1, THR, 0, nid % 3, {"lag": HALF_RANGE}))
    # a kill just after the decision, while the second metric and the cell timing are both to come
    nid = int(rng.integers(0, 1008))
    out.append(([{"nid": nid, "delay": -3}], 10.0, "three_path", -1, -1, THR, 1490, nid % 3))
    # kills in the first sweep, between the sweeps and in the second sweep, each followed by a
    # tracking candidate, which has no timing stage for the sweeps to delay, and the last one by
    # the retry of a pair
    for kill_at in (30, 66, 100):
        nid = int(rng.integers(0, 1008))
        out.append(([{"nid": nid}], 5.0, "three_path", -1, -1, THR, kill_at, nid % 3))
        nid = int(rng.integers(0, 1008))
        out.append(([{"nid": nid}], 5.0, "three_path", -1, nid, THR, 0, nid % 3))
    strong = int(rng.integers(0, 336)) * 3 + 1
    weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
    pair = [{"nid": strong}, {"nid": weak, "power_db": -3.0, "delay": 10}]
    out.append((pair, 15.0, "three_path", -1, -1, THR, 100, 1))
    out.append((pair, 15.0, "three_path", strong // 3, -1, THR, 0, 1))
    return out


def directed(cells, snr, kind, exclude, known, expect):
    """Expected identity fields of the cancellation rule, for a model without it.

    The cancellation leaves the ranking of a search candidate without an exclusion and every
    tracking result as they were. The retry of a pair reports the weaker cell and passes, and
    its metrics are left to the model. The second metric of an N_ID1 with no cell averages
    1.0, far below THR_SSS, and for the weaker cell of a noiseless flat pair that ranks second
    it is about 110 (SSS detector section, Second metric).
    """
    out = dict(expect)
    if known >= 0:
        return out, CHECK_ALL
    if exclude >= 0:
        weak = [c["nid"] for c in cells if c["nid"] // 3 != exclude]
        out["nid"] = weak[0]
        out["fail"] = 0
        return out, 0
    if expect["fail"]:
        return out, CHECK_ALL
    weak = [c["nid"] for c in cells if c.get("power_db", 0.0) < 0.0]
    ranked_weak = bool(weak) and expect["second_nid1"] == weak[0] // 3
    if ranked_weak and not (snr is None and kind == "flat"):
        return out, CHECK_METRIC | CHECK_SECOND_NID1
    out["second_valid"] = int(ranked_weak)
    return out, CHECK_METRIC | CHECK_SECOND_NID1 | CHECK_SECOND_VALID


def measured_of(expect, exclude, known, lag, half):
    """Measured candidates, from the model where it has the rule and otherwise from the SSS
    detector section (Cell timing), where every search candidate that passes is measured."""
    if expect["fail"]:
        return 0
    rule = getattr(sss_model, "sss_measured", None)
    if rule is not None:
        return int(rule(exclude, known, expect["second_valid"], lag, half))
    return int(known < 0)


def lag_range(cells, snr, kind, expect, nid2, measured):
    """Expected range of the cell timing lag, from the rule of the SSS detector section."""
    if not measured:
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
    # the model offers the cancellation once it follows the SSS detector section
    model_cancels = hasattr(sss_model, "sss_cancel")
    left = 0
    for number, (cells, snr, kind, exclude, known, thr, kill_at, nid2, *extra) in enumerate(all_cases):
        options = extra[0] if extra else {}
        half = options.get("half", HALF_RANGE)
        # inside the half range unless the case sets it
        lag = options.get("lag", number % (2 * HALF_RANGE - 1) - (HALF_RANGE - 1))
        rx, _ = re_stim.received(rng, cells, snr, 2, kind)
        re, im = re_stim.rebuf_words(rx, nid2, rng=rng)
        expect = sss_model.sss_detect(re, im, nid2, exclude, known, thr, args.antennas)
        check = CHECK_ALL
        if not model_cancels:
            expect, check = directed(cells, snr, kind, exclude, known, expect)
            if not expect["fail"] and not kill_at:
                left += bin(CHECK_ALL & ~check).count("1")
        if kill_at:
            end = END_KILL
        else:
            end = END_FAIL if expect["fail"] else END_NONE
        slot = number % 8
        rebuf = number % 3
        fine_timing = int(rng.integers(0, 1 << 32))
        measured = measured_of(expect, exclude, known, lag, half)
        low, high = lag_range(cells, snr, kind, expect, nid2, measured)
        if measured and timing is not None:
            low = high = timing(re, im, expect["nid"], FRACTION, args.antennas)["lag"]
        lines.append(" ".join(str(v) for v in (
            slot, rebuf, nid2, int(exclude >= 0), max(exclude, 0), int(known >= 0), max(known, 0),
            thr, kill_at, end, expect["nid"], expect["sss_metric"], expect["second_nid1"],
            expect["second_metric"], expect["second_valid"], fine_timing, FRACTION, measured,
            low, high, check, lag, half, options.get("hold", 0))))
        for w in range(256):
            lines.append(" ".join(f"{int(re[w][e])} {int(im[w][e])}" for e in range(8)))
        print(f"case {number}: end {end} nid {expect['nid']} metric {expect['sss_metric']} "
              f"second {expect['second_nid1']} {expect['second_metric']} shift {expect['shift']}"
              + (f" lag {low} to {high}" if measured else "") + f" fine lag {lag} of {half}"
              + f" measured {measured} check {check}")
    if not model_cancels:
        print(f"the model has no cancellation: {left} result fields checked as directed only")
    with open(os.path.join(args.out), "w", encoding="ascii") as handle:
        handle.write(f"{len(all_cases)}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
