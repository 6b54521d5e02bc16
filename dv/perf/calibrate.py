"""Thresholds for 1% false alarm per window, from noise-only windows."""

import argparse
import json
import sys
import time

import numpy as np

import trials

# model name and antennas of every calibrated configuration
CONFIGS = (("fixed", 2), ("float", 2), ("fixed", 1))


def noise_window(task):
    antennas, number, with_float = task
    trial = trials.make_trial(trials.SET_NOISE, antennas, number, None, signal=False)
    fixed = trials.summary(trials.run_fixed(trial))[:3]
    ideal = trials.summary(trials.run_float(trial))[:3] if with_float else None
    return fixed, ideal


def false_alarm(metrics, thresholds):
    return float(np.mean(np.all(metrics >= np.asarray(thresholds)[None, :], axis=1)))


def equal_quantile(metrics, limit):
    """Lowest common rank whose thresholds keep the false alarm at or below the limit.

    Every step takes the same rank of its own sorted noise metrics, so each
    step rejects the same share of noise windows on its own.
    """
    ordered = np.sort(metrics, axis=0)
    low, high = 0, len(ordered) - 1
    if false_alarm(metrics, ordered[high]) > limit:
        raise RuntimeError("no common rank reaches the false-alarm limit")
    while low < high:
        middle = (low + high) // 2
        if false_alarm(metrics, ordered[middle]) <= limit:
            high = middle
        else:
            low = middle + 1
    return low, ordered[low]


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--windows", type=int, default=trials.NOISE_WINDOWS)
    args = parser.parse_args(argv)
    start = time.time()

    tasks = [(antennas, number, antennas == 2) for antennas in (2, 1) for number in range(args.windows)]
    results = trials.pool_map(noise_window, tasks)
    metrics = {
        ("fixed", 2): np.array([r[0] for t, r in zip(tasks, results) if t[0] == 2]),
        ("float", 2): np.array([r[1] for t, r in zip(tasks, results) if t[0] == 2]),
        ("fixed", 1): np.array([r[0] for t, r in zip(tasks, results) if t[0] == 1]),
    }

    report = {"false_alarm_limit": trials.FALSE_ALARM, "windows": args.windows, "configs": {}}
    print(f"noise-only windows: {args.windows} per configuration, false-alarm limit "
          f"{100 * trials.FALSE_ALARM:.1f}% per window")
    print(f"{'model':8} {'antennas':>8} {'rank':>6} {'quantile':>9} {'PSS quality':>12} "
          f"{'SSS metric':>11} {'DMRS metric':>12} {'false alarm':>12}")
    for model, antennas in CONFIGS:
        values = metrics[(model, antennas)]
        rank, thresholds = equal_quantile(values, trials.FALSE_ALARM)
        if model == "fixed":
            thresholds = [int(v) for v in thresholds]
        else:
            thresholds = [float(v) for v in thresholds]
        achieved = false_alarm(values, thresholds)
        report["configs"][f"{model}_{antennas}"] = {
            "rank": int(rank),
            "quantile": rank / len(values),
            "thresholds": thresholds,
            "false_alarm": achieved,
        }
        print(f"{model:8} {antennas:>8} {rank:>6} {rank / len(values):>9.4f} {thresholds[0]:>12.1f} "
              f"{thresholds[1]:>11.1f} {thresholds[2]:>12.1f} {100 * achieved:>11.2f}%")

    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(report, handle, indent=2)
    print(f"calibration took {time.time() - start:.0f} s on {trials.workers()} workers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
