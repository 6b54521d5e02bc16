"""Thresholds for 1% false alarm per window, from noise-only streams through the whole chain."""

import argparse
import json
import sys
import time

import numpy as np

import trials

# model name and antennas of every calibrated configuration, per setting of the search registers
CONFIGS = {"reset": (("fixed", 2), ("float", 2), ("fixed", 1)), "quant": (("fixed", 2), ("float", 2))}
SEARCHES = {"reset": trials.RESET_SEARCH, "quant": trials.QUANT_SEARCH}


def noise_window(task):
    """Metrics of one noise-only stream for every configuration that has its antenna count."""
    antennas, number = task
    trial = trials.make_trial(trials.SET_NOISE, antennas, number, None, signal=False)
    out = {}
    for model, run in (("fixed", trials.run_fixed_each), ("float", trials.run_float_each)):
        names = [name for name, configs in CONFIGS.items() if (model, antennas) in configs]
        if names:
            found = run(trial, [SEARCHES[name] for name in names])
            out.update({(name, model): metrics_of(runs) for name, runs in zip(names, found)})
    return out


def metrics_of(found):
    return [(entry["quality"], entry["sss"], entry["dmrs"]) for entry in found]


def false_alarm(windows, thresholds):
    """Share of windows in which any candidate passes all three thresholds."""
    limit = np.asarray(thresholds)
    hits = [bool(np.any(np.all(np.asarray(m) >= limit, axis=1))) for m in windows if m]
    return float(np.sum(hits)) / len(windows)


def equal_quantile(windows, limit):
    """Lowest common rank whose thresholds keep the false alarm at or below the limit.

    Each step's threshold is taken at the same rank of the per-window largest
    value of its own metric (0 for a window without a candidate), so each step
    rejects the same share of noise windows on its own.
    """
    largest = np.array([np.max(m, axis=0) if m else np.zeros(3) for m in windows])
    ordered = np.sort(largest, axis=0)
    top = np.max(ordered, axis=0) + 1
    if false_alarm(windows, ordered[0]) <= limit:
        return 0, ordered[0]
    low, high = 0, len(ordered)
    while low < high:
        middle = (low + high) // 2
        row = ordered[middle] if middle < len(ordered) else top
        if false_alarm(windows, row) <= limit:
            high = middle
        else:
            low = middle + 1
    return low, ordered[low] if low < len(ordered) else top


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--windows", type=int, default=trials.NOISE_WINDOWS)
    args = parser.parse_args(argv)
    start = time.time()

    tasks = [(antennas, number) for antennas in (2, 1) for number in range(args.windows)]
    results = trials.pool_map(noise_window, tasks)

    report = {"false_alarm_limit": trials.FALSE_ALARM, "windows": args.windows}
    print(f"noise-only streams: {args.windows} per configuration, false-alarm limit "
          f"{100 * trials.FALSE_ALARM:.1f}% per window")
    print(f"{'search':>14} {'model':8} {'antennas':>8} {'dispatching':>12} {'candidates':>11} {'rank':>6} "
          f"{'PSS quality':>12} {'SSS metric':>11} {'DMRS metric':>12} {'false alarm':>12}")
    for name, configs in CONFIGS.items():
        cfar, dispatch = SEARCHES[name]
        calibrated = {}
        for model, antennas in configs:
            values = [r[(name, model)] for t, r in zip(tasks, results) if t[0] == antennas]
            rank, thresholds = equal_quantile(values, trials.FALSE_ALARM)
            if model == "fixed":
                thresholds = [int(np.ceil(v)) for v in thresholds]
            else:
                thresholds = [float(v) for v in thresholds]
            achieved = false_alarm(values, thresholds)
            dispatching = sum(1 for m in values if m) / len(values)
            candidates = sum(len(m) for m in values)
            calibrated[f"{model}_{antennas}"] = {
                "rank": int(rank),
                "thresholds": thresholds,
                "false_alarm": achieved,
                "dispatching": dispatching,
                "candidates": candidates,
                "false_alarm_at_zero": false_alarm(values, (0, 0, 0)),
            }
            print(f"{cfar:#06x},{dispatch:#06x} {model:8} {antennas:>8} {100 * dispatching:>11.2f}% "
                  f"{candidates:>11} {rank:>6} {thresholds[0]:>12.1f} {thresholds[1]:>11.1f} "
                  f"{thresholds[2]:>12.1f} {100 * achieved:>11.2f}%")
        # the reset setting keeps the top-level keys that the other measurements read
        if name == "reset":
            report["configs"] = calibrated
        else:
            report[name] = {"search": [cfar, dispatch], "configs": calibrated}

    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(report, handle, indent=2)
    print(f"calibration took {time.time() - start:.0f} s on {trials.workers()} workers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
