"""N_ID accuracy at -3 dB and residual CFO at 0 dB with the bit-accurate model."""

import argparse
import json
import sys
import time

import numpy as np

import trials
from ffmodel import chain

ACCURACY_SNR_DB = -3.0
CFO_SNR_DB = 0.0
DETECT_TRIALS = 2000
MIN_ACCURACY = 0.99
MAX_CFO_RMS = 0.02


def run_window(task):
    family, antennas, number, snr_db, thresholds = task
    trial = trials.make_trial(family, antennas, number, snr_db)
    out = trials.run_fixed(trial, thresholds)
    found = out["sss"]["nid"] if out["end"] == chain.END_REPORTED else None
    cfo = out["sync"]["cfo"] + out["dmrs"]["residual_cfo"] if found is not None else None
    return trial.seed, trial.nid, out["end"], found, cfo, trial.cfo_sc


def measure(antennas, thresholds, count):
    accuracy_tasks = [(trials.SET_DETECT, antennas, n, ACCURACY_SNR_DB, thresholds) for n in range(count)]
    cfo_tasks = [(trials.SET_CFO, antennas, n, CFO_SNR_DB, thresholds) for n in range(count)]
    results = trials.pool_map(run_window, accuracy_tasks + cfo_tasks)
    accuracy_runs = results[:count]
    cfo_runs = results[count:]

    misses = []
    reported = 0
    correct = 0
    for number, (seed, nid, end, found, _, _) in enumerate(accuracy_runs):
        if found is None:
            misses.append((number, seed, nid, end))
            continue
        reported += 1
        if found == nid:
            correct += 1
        else:
            misses.append((number, seed, nid, f"N_ID {found}"))

    errors = np.array([cfo / 4096.0 - truth for _, _, _, found, cfo, truth in cfo_runs if found is not None])
    return {
        "antennas": antennas,
        "thresholds": thresholds,
        "trials": count,
        "reported": reported,
        "correct": correct,
        "accuracy": correct / reported if reported else 0.0,
        "detection": correct / count,
        "misses": misses,
        "cfo_reported": int(errors.size),
        "cfo_rms": float(np.sqrt(np.mean(errors**2))) if errors.size else float("inf"),
        "cfo_max": float(np.max(np.abs(errors))) if errors.size else float("inf"),
    }


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--thresholds", required=True, help="file written by calibrate.py")
    parser.add_argument("--out", required=True)
    parser.add_argument("--trials", type=int, default=DETECT_TRIALS)
    args = parser.parse_args(argv)
    start = time.time()
    with open(args.thresholds, encoding="utf-8") as handle:
        calibration = json.load(handle)["configs"]

    report = {}
    failures = []
    for antennas in (2, 1):
        result = measure(antennas, calibration[f"fixed_{antennas}"]["thresholds"], args.trials)
        report[antennas] = result
        print(f"{antennas} antenna{'s' if antennas > 1 else ''}, thresholds {result['thresholds']}")
        print(f"  misses and wrong N_ID at {ACCURACY_SNR_DB:.0f} dB ({len(result['misses'])}):")
        print(f"  {'trial':>6} {'seed':>20} {'N_ID sent':>10}  found or failing step")
        for number, seed, nid, outcome in result["misses"]:
            print(f"  {number:>6} {seed:>20} {nid:>10}  {outcome}")
        accuracy_ok = result["accuracy"] >= MIN_ACCURACY
        cfo_ok = result["cfo_rms"] <= MAX_CFO_RMS
        print(f"  N_ID accuracy at {ACCURACY_SNR_DB:.0f} dB: {result['correct']} of {result['reported']} "
              f"reported ({100 * result['accuracy']:.2f}%, target at least {100 * MIN_ACCURACY:.0f}%) "
              f"{'met' if accuracy_ok else 'MISSED'}; detected {100 * result['detection']:.2f}% "
              f"of {result['trials']}")
        print(f"  residual CFO at {CFO_SNR_DB:.0f} dB: {100 * result['cfo_rms']:.3f}% of the subcarrier "
              f"spacing RMS over {result['cfo_reported']} reported (largest {100 * result['cfo_max']:.2f}%, "
              f"target at most {100 * MAX_CFO_RMS:.0f}%) {'met' if cfo_ok else 'MISSED'}")
        if not accuracy_ok:
            failures.append(f"N_ID accuracy {100 * result['accuracy']:.2f}% with {antennas} antennas")
        if not cfo_ok:
            failures.append(f"residual CFO {100 * result['cfo_rms']:.3f}% with {antennas} antennas")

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
