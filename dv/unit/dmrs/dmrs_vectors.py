#!/usr/bin/env python3
"""Write the DMRS detector unit-test cases with their expected results."""

import argparse
import inspect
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
    """(cells, snr, channel, cfo, lmax, known index or -1, thr, kill_at, peak, excluded N_ID1 or -1).

    The first cell is the one the candidate reports.
    """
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
    out = [case + (-1,) for case in out]
    # the retry with an excluded N_ID1: the weaker of two cells of one N_ID2, without noise 20
    # samples later, on three paths 6 samples later, with a kill in the own-SSS sweep, and a
    # cell that is not there
    for snr, kind, delay, kill_at in ((None, "flat", 20, 0), (15.0, "three_path", 6, 0),
                                      (15.0, "three_path", -12, 480)):
        strong = int(rng.integers(0, 336)) * 3 + int(rng.integers(0, 3))
        weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
        pair = [{"nid": weak, "ibar": int(rng.integers(0, 8)), "power_db": -3.0, "delay": delay},
                {"nid": strong, "ibar": int(rng.integers(0, 8))}]
        out.append((pair, snr, kind, 0.0, 8, -1, THR, kill_at, 20000, strong // 3))
    absent = (weak + 3 * 41) % 1008
    pair = [{"nid": absent, "ibar": 0, "power_db": -60.0}, {"nid": strong, "ibar": 2}]
    out.append((pair, 15.0, "three_path", 0.0, 8, -1, THR, 0, 20000, strong // 3))
    return out


def kill_cases(rng):
    """Kills in every sweep and drain, each followed by a candidate that must match the model.

    The unit clock closes one cycle after a kill, so whatever the kill leaves in a pipeline
    reaches the next candidate. A measured candidate follows the kills in the own-SSS sweep
    and in its sixteen ratios.
    """
    out = []

    def cell():
        return [{"nid": int(rng.integers(0, 1008)), "ibar": int(rng.integers(0, 8))}]

    for kill_at in (4, 120, 218, 400, 402, 436, 454, 470, 600, 726, 900):
        out.append((cell(), 5.0, "three_path", 0.0, 8, -1, THR, kill_at, 20000, -1))
        out.append((cell(), 5.0, "three_path", 0.01, 8, -1, THR, 0, 20000, -1))
    for kill_at in (500, 590):
        for kill in (kill_at, 0):
            strong = int(rng.integers(0, 336)) * 3 + int(rng.integers(0, 3))
            weak = (strong + 3 * int(rng.integers(1, 335))) % 1008
            pair = [{"nid": weak, "ibar": int(rng.integers(0, 8)), "power_db": -3.0, "delay": 6},
                    {"nid": strong, "ibar": int(rng.integers(0, 8))}]
            out.append((pair, 15.0, "three_path", 0.0, 8, -1, THR, kill, 20000, strong // 3))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    all_cases = cases(rng) + kill_cases(np.random.default_rng(args.seed + 1))
    # the model offers the measured candidate once it follows the DMRS detector section
    model_measures = "exclude_nid1" in inspect.signature(dmrs_detect).parameters
    directed = 0
    for number, (cells, snr, kind, cfo, lmax, known, thr, kill_at, peak, excluded) in enumerate(all_cases):
        nid = cells[0]["nid"] if cells else int(rng.integers(0, 1008))
        rx, _ = re_stim.received(rng, cells, snr, 2, kind, cfo_sc=cfo)
        re, im = re_stim.rebuf_words(rx, nid % 3, peak=peak, rng=rng)
        check = 1
        if excluded < 0:
            expect = dmrs_detect(re, im, nid, lmax, known, thr, args.antennas)
        elif model_measures:
            expect = dmrs_detect(re, im, nid, lmax, known, thr, args.antennas, exclude_nid1=excluded)
        else:
            # without the rule in the model only the decision is checked: the cell is found with
            # its own i_SSB, and a cell that is not there fails
            expect = dmrs_detect(re, im, nid, lmax, known, thr, args.antennas)
            present = cells[0].get("power_db", 0.0) > -20.0
            expect = dict(expect, fail=int(not present), issb=cells[0]["ibar"] if present else 0)
            check = 0
            directed += 1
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
            end, expect["issb"], expect["dmrs_metric"], *fields, int(excluded >= 0), max(excluded, 0),
            check)))
        lines.append(" ".join(str(v) for v in soft))
        for w in range(256):
            lines.append(" ".join(f"{int(re[w][e])} {int(im[w][e])}" for e in range(8)))
        print(f"case {number}: end {end} issb {expect['issb']} metric {expect['dmrs_metric']} "
              f"cfo {fields[0]} sigma {expect['sigma']} check {check}")
    if directed:
        print(f"the model has no measured candidate: {directed} cases checked for end and i_SSB only")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(all_cases)}\n")
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
