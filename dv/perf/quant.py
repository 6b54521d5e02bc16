"""Quantization loss of the whole chain at 90% detection and 1% false alarm per window."""

import argparse
import json
import sys
import time

import numpy as np
from scipy import optimize, stats

import trials

TARGET_DETECTION = 0.9
MAX_LOSS_DB = 0.5
ANTENNAS = 2


def signal_window(task):
    snr_db, number = task
    trial = trials.make_trial(trials.SET_QUANT, ANTENNAS, number, snr_db)
    return (trial.nid, trials.run_fixed(trial, trials.QUANT_SEARCH),
            trials.run_float(trial, trials.QUANT_SEARCH))


def detected(nid, found, thresholds):
    return any(entry["nid"] == nid for entry in trials.reported(found, thresholds))


def fit_probit(snr_db, hits, counts):
    """Maximum-likelihood fit of P(snr) = Phi(a + b snr); returns (a, b)."""
    snr_db = np.asarray(snr_db, dtype=float)
    hits = np.asarray(hits, dtype=float)
    counts = np.asarray(counts, dtype=float)

    def cost(params):
        p = np.clip(stats.norm.cdf(params[0] + params[1] * snr_db), 1e-12, 1 - 1e-12)
        return -np.sum(hits * np.log(p) + (counts - hits) * np.log(1 - p))

    share = np.clip(hits / counts, 0.01, 0.99)
    start = np.polyfit(snr_db, stats.norm.ppf(share), 1)[::-1]
    result = optimize.minimize(cost, start, method="Nelder-Mead", options={"xatol": 1e-9, "fatol": 1e-9})
    if not result.success:
        raise RuntimeError(f"probit fit did not converge: {result.message}")
    return result.x


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--thresholds", required=True, help="file written by calibrate.py")
    parser.add_argument("--out", required=True)
    parser.add_argument("--trials", type=int, default=trials.QUANT_TRIALS)
    args = parser.parse_args(argv)
    start = time.time()

    with open(args.thresholds, encoding="utf-8") as handle:
        calibration = json.load(handle)["quant"]
    if tuple(calibration["search"]) != trials.QUANT_SEARCH:
        print(f"TEST FAILED thresholds calibrated at search registers {calibration['search']}, "
              f"not {list(trials.QUANT_SEARCH)}")
        return 1
    configs = {"bit-accurate": calibration["configs"][f"fixed_{ANTENNAS}"],
               "floating-point": calibration["configs"][f"float_{ANTENNAS}"]}
    models = {name: config["thresholds"] for name, config in configs.items()}

    grid = trials.LOSS_SNR_DB
    tasks = [(snr, number) for snr in grid for number in range(args.trials)]
    results = trials.pool_map(signal_window, tasks)

    hits = {name: np.zeros(len(grid), dtype=int) for name in models}
    for (snr, _), (nid, fixed, ideal) in zip(tasks, results):
        point = grid.index(snr)
        hits["bit-accurate"][point] += detected(nid, fixed, models["bit-accurate"])
        hits["floating-point"][point] += detected(nid, ideal, models["floating-point"])

    cfar, dispatch = trials.QUANT_SEARCH
    print(f"detection over {args.trials} bursts per point, {ANTENNAS} antennas, three-path channel, "
          f"offsets across +-{trials.MAX_CFO_SC} subcarriers, input at 2^{trials.DEC_STAGES} times the SSB rate")
    print(f"SEARCH_CFAR {cfar:#06x}, SEARCH_DISPATCH {dispatch:#06x}")
    for name, config in configs.items():
        print(f"{name}: thresholds {config['thresholds']}, false alarm {100 * config['false_alarm']:.2f}% "
              f"per window, noise dispatching in {100 * config['dispatching']:.2f}% of windows")
    print(f"{'SNR dB':>7} {'bit-accurate':>13} {'floating-point':>15}")
    for point, snr in enumerate(grid):
        print(f"{snr:>7.2f} {100 * hits['bit-accurate'][point] / args.trials:>12.2f}% "
              f"{100 * hits['floating-point'][point] / args.trials:>14.2f}%")

    report = {"trials_per_point": args.trials, "snr_db": list(grid), "antennas": ANTENNAS,
              "search": list(trials.QUANT_SEARCH), "models": {}}
    errors = []
    crossing = {}
    for name, thresholds in models.items():
        a, b = fit_probit(grid, hits[name], [args.trials] * len(grid))
        snr90 = (stats.norm.ppf(TARGET_DETECTION) - a) / b
        crossing[name] = snr90
        report["models"][name] = {"thresholds": thresholds, "false_alarm": configs[name]["false_alarm"],
                                  "detected": hits[name].tolist(), "probit": [a, b], "snr90_db": snr90}
        if b <= 0 or not grid[0] <= snr90 <= grid[-1]:
            errors.append(f"{name} 90% point {snr90:.2f} dB lies outside the measured grid")
        print(f"{name}: 90% detection at {snr90:.2f} dB per-RE SNR (probit fit)")

    loss = crossing["bit-accurate"] - crossing["floating-point"]
    report["loss_db"] = loss
    print(f"quantization loss {loss:.2f} dB, target at most {MAX_LOSS_DB} dB")
    if loss > MAX_LOSS_DB:
        errors.append(f"quantization loss {loss:.2f} dB exceeds {MAX_LOSS_DB} dB")
    with open(args.out, "w", encoding="utf-8") as handle:
        json.dump(report, handle, indent=2)
    print(f"measurement took {time.time() - start:.0f} s on {trials.workers()} workers")
    if errors:
        print(f"TEST FAILED {errors[0]}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
