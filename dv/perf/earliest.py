"""Fine-sync window placement on the three-path channel at 0 dB."""

import argparse
import json
import sys
import time

import numpy as np

import trials
from ffmodel import fine_sync, ring

SNR_DB = 0.0
DRAWS = 1000
CLEAN_DRAWS = 200
DELAY_SPREAD = trials.PATH_DELAYS[-1]
MANTISSA_MAX = 511


def fine_timing(task):
    antennas, number, clean = task
    if clean:
        trial = trials.make_trial(trials.SET_CLEAN, antennas, number, np.inf, paths=(0,))
        spread = 0
    else:
        trial = trials.make_trial(trials.SET_EARLIEST, antennas, number, SNR_DB)
        spread = DELAY_SPREAD
    config = trials.settings(trial)
    half_range = config.half_range
    # every path within the lags that fine sync searches
    draw = np.random.default_rng(list(trial.key))
    coarse = trial.pss_start - int(draw.integers(-half_range, half_range - spread + 1))
    # the nearest of the five search hypotheses
    hypothesis = int(np.clip(np.round(2.0 * trial.cfo_sc), -2, 2))
    cand = {"coarse_timing": coarse, "coarse_cfo": 2048 * hypothesis, "nid2": trial.nid % 3}
    thr = {"half_range": half_range, "peak_fraction": config.peak_fraction, "quality_min": 0}

    out = trials.presented(trial)
    first, last = trials.window_of(coarse, half_range)
    held = ring.window(out["ssb_index"], out["ssb_exp"], out["ssb_bad"], out["ssb_mantissa"], first, last)
    if held["status"] != "complete":
        raise RuntimeError(f"trial {trial.seed}: window {held['status']}")
    fixed = fine_sync.fine_sync(held["re"], held["im"], held["exp"], held["first"], cand, thr)
    ssb_index, z = trials.float_ingress(trial)
    ideal = fine_sync.fine_sync_float(z, int(ssb_index[0]), cand, thr)
    # a PSS mantissa at either end of the 10-bit range was clipped by the ingress
    pss = slice(trial.pss_start - held["first"], trial.pss_start - held["first"] + 256)
    parts = np.stack((held["re"][:, pss], held["im"][:, pss]))
    clipped = int(np.sum(np.any((parts >= MANTISSA_MAX) | (parts <= -MANTISSA_MAX - 1), axis=(0, 1))))
    return trial.seed, trial.pss_start, coarse, int(fixed["fine_timing"]), int(ideal["fine_timing"]), clipped


def histogram(offsets):
    values, counts = np.unique(offsets, return_counts=True)
    return ", ".join(f"{v:+d}: {c}" for v, c in zip(values, counts)), values, counts


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--draws", type=int, default=DRAWS)
    parser.add_argument("--clean-draws", type=int, default=CLEAN_DRAWS)
    args = parser.parse_args(argv)
    start = time.time()

    advance = min(trials.FINE_SYNC >> 16 & 0x1F, trials.CP)
    tasks = [(antennas, number, False) for antennas in (2, 1) for number in range(args.draws)]
    tasks += [(antennas, number, True) for antennas in (2, 1) for number in range(args.clean_draws)]
    results = trials.pool_map(fine_timing, tasks)

    print(f"{args.draws} channel draws per antenna count at {SNR_DB:.0f} dB, paths at "
          f"{', '.join(str(d) for d in trials.PATH_DELAYS)} SSB-rate samples, window advance {advance}")
    margin = trials.CP - DELAY_SPREAD
    print(f"{'antennas':>8} {'model':>15} {'late':>6} {'early':>6} {'latest start':>13}  "
          f"window start - first path: count")
    report = {"draws": args.draws, "clean_draws": args.clean_draws, "advance": advance, "configs": {}, "clean": {}}
    failures = []
    for antennas in (2, 1):
        rows = [r for t, r in zip(tasks, results) if t[0] == antennas and not t[2]]
        for column, name in ((3, "bit-accurate"), (4, "floating-point")):
            offsets = np.array([row[column] - advance - row[1] for row in rows])
            late = [(row[0], int(offset)) for row, offset in zip(rows, offsets) if offset > 0]
            early = int(np.sum(offsets < -margin))
            spread, values, counts = histogram(offsets)
            print(f"{antennas:>8} {name:>15} {len(late):>6} {early:>6} {int(offsets.max()):>+13d}  {spread}")
            for seed, offset in late[:20]:
                print(f"{'':>8} late by {offset} samples, seed {seed}")
            report["configs"][f"{name}_{antennas}"] = {
                "late": len(late), "early": early, "latest": int(offsets.max()),
                "histogram": {int(v): int(c) for v, c in zip(values, counts)}}
            if late:
                failures.append(f"{name} with {antennas} antennas starts {len(late)} windows after the first path")

    # a lone path without noise, where the window should start exactly the advance ahead of it
    print(f"{args.clean_draws} draws per antenna count of one path without noise")
    print(f"{'antennas':>8} {'model':>15} {'ahead':>6} {'late':>6} {'clipped PSS samples, ahead / others':>36}  "
          f"window start - path: count")
    for antennas in (2, 1):
        rows = [r for t, r in zip(tasks, results) if t[0] == antennas and t[2]]
        clipped = np.array([row[5] for row in rows])
        for column, name in ((3, "bit-accurate"), (4, "floating-point")):
            offsets = np.array([row[column] - advance - row[1] for row in rows])
            ahead = int(np.sum(offsets < -advance))
            late = int(np.sum(offsets > -advance))
            early = offsets < -advance
            clipped_ahead = float(np.mean(clipped[early])) if early.any() else 0.0
            clipped_other = float(np.mean(clipped[~early])) if (~early).any() else 0.0
            spread, values, counts = histogram(offsets)
            # the clipping is that of the ring mantissas, which only the bit-accurate mode reads
            clip_text = f"{clipped_ahead:.1f} / {clipped_other:.1f}" if column == 3 else "-"
            print(f"{antennas:>8} {name:>15} {ahead:>6} {late:>6} {clip_text:>36}  {spread}")
            report["clean"][f"{name}_{antennas}"] = {
                "ahead": ahead, "late": late, "clipped_ahead": clipped_ahead, "clipped_other": clipped_other,
                "histogram": {int(v): int(c) for v, c in zip(values, counts)}}

    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(report, handle, indent=2)
    print(f"measurement took {time.time() - start:.0f} s on {trials.workers()} workers")
    if failures:
        print(f"TEST FAILED {'; '.join(failures)}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
