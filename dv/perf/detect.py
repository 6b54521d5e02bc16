"""N_ID accuracy at -3 dB and residual CFO at 0 dB with the bit-accurate model, from the input stream."""

import argparse
import json
import sys
import time

import numpy as np

import trials

ACCURACY_SNR_DB = -3.0
CFO_SNR_DB = 0.0
DETECT_TRIALS = 2000
MIN_ACCURACY = 0.99
MAX_CFO_RMS = 0.02


def run_window(task):
    family, antennas, number, snr_db = task
    trial = trials.make_trial(family, antennas, number, snr_db)
    return trial.seed, trial.nid, trial.cfo_sc, trials.run_fixed(trial)


def measure(antennas, thresholds, count):
    accuracy_tasks = [(trials.SET_DETECT, antennas, n, ACCURACY_SNR_DB) for n in range(count)]
    cfo_tasks = [(trials.SET_CFO, antennas, n, CFO_SNR_DB) for n in range(count)]
    results = trials.pool_map(run_window, accuracy_tasks + cfo_tasks)
    accuracy_runs = results[:count]
    cfo_runs = results[count:]

    misses = []
    reported = 0
    correct = 0
    detected = 0
    for number, (seed, nid, _, found) in enumerate(accuracy_runs):
        kept = trials.reported(found, thresholds)
        reported += len(kept)
        hits = sum(entry["nid"] == nid for entry in kept)
        correct += hits
        detected += hits > 0
        if hits == 0 or hits < len(kept):
            misses.append((number, seed, nid, trials.failing_step(found, thresholds)))

    errors = []
    for _, nid, truth, found in cfo_runs:
        for entry in trials.reported(found, thresholds):
            if entry["nid"] == nid:
                errors.append(entry["cfo"] / 4096.0 - truth)
    errors = np.array(errors)
    return {
        "antennas": antennas,
        "thresholds": thresholds,
        "trials": count,
        "reported": reported,
        "correct": correct,
        "accuracy": correct / reported if reported else 0.0,
        "detection": detected / count,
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
        print(f"  bursts at {ACCURACY_SNR_DB:.0f} dB without a report of the cell or with a wrong N_ID "
              f"({len(result['misses'])}):")
        print(f"  {'trial':>6} {'seed':>20} {'N_ID sent':>10}  per dispatch, the failing step or the N_ID found")
        for number, seed, nid, outcome in result["misses"]:
            print(f"  {number:>6} {seed:>20} {nid:>10}  {outcome}")
        accuracy_ok = result["accuracy"] >= MIN_ACCURACY
        cfo_ok = result["cfo_rms"] <= MAX_CFO_RMS
        print(f"  N_ID accuracy at {ACCURACY_SNR_DB:.0f} dB: {result['correct']} of {result['reported']} "
              f"reported ({100 * result['accuracy']:.2f}%, target at least {100 * MIN_ACCURACY:.0f}%) "
              f"{'met' if accuracy_ok else 'MISSED'}, cell reported in {100 * result['detection']:.2f}% "
              f"of {result['trials']} bursts")
        print(f"  residual CFO at {CFO_SNR_DB:.0f} dB: {100 * result['cfo_rms']:.3f}% of the subcarrier "
              f"spacing RMS over {result['cfo_reported']} reports of the cell (largest {100 * result['cfo_max']:.2f}%, "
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
