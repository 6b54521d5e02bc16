"""Stimulus and expected unit outputs of the RTL chain testbench."""

import argparse
import json
import sys

import trials
from ffmodel import chain, meas
from ffmodel.block import measurement_input

END_CODES = {chain.END_REPORTED: 0, chain.END_FREQ_FAIL: 1, chain.END_IDENTITY_FAIL: 2,
             chain.END_DMRS_FAIL: 3}
ANTENNAS = 2
SLOTS = 8
THRESHOLD_MAX = 65535

# thresholds of the short run, one trial per end
SHORT_THRESHOLDS = ((0, 0, 0), (0, 0, 0), (THRESHOLD_MAX, 0, 0), (0, THRESHOLD_MAX, 0),
                    (0, 0, THRESHOLD_MAX))
MEAS_JOB = {"lmax": trials.LMAX, "scs_code": 1, "period_code": 2}


def trial_lines(number, snr_db, thresholds, table):
    trial = trials.make_trial(trials.SET_QUANT, ANTENNAS, number, snr_db)
    base = number * trials.STREAM
    ingress_out = trials.presented(trial, base)
    out = trials.run_fixed(trial, thresholds, base, ingress_out)
    cand = trials.candidate(trial, base)
    end = END_CODES[out["end"]]

    lines = [" ".join(str(v) for v in (
        "trial", number, number % SLOTS, *thresholds, trials.PEAK_FRACTION, trials.HALF_RANGE,
        trials.ADVANCE, trial.symbol_phase, cand.nid2, cand.coarse_timing,
        cand.coarse_cfo, cand.window_first, cand.window_last, ingress_out["ssb_index"].size))]
    mantissa = ingress_out["ssb_mantissa"]
    for n in range(ingress_out["ssb_index"].size):
        lines.append(" ".join(str(int(v)) for v in (
            ingress_out["ssb_index"][n], ingress_out["ssb_exp"][n], int(ingress_out["ssb_bad"][n]),
            mantissa[0, 0, n], mantissa[0, 1, n], mantissa[1, 0, n], mantissa[1, 1, n])))

    lines.append(f"end {end}")
    if end == 1:
        return lines, out
    sync = out["sync"]
    lines.append(f"sync {sync['fine_timing']} {sync['cfo']} {sync['pss_quality']}")
    dem = out["demod"]
    words = [w for w in range(ANTENNAS * 128) if dem["written"][w]]
    lines.append(f"demod {dem['re_exp']} {dem['pss_metric']} {dem['rssi_energy']} {dem['rssi_exp']} {len(words)}")
    for w in words:
        pairs = " ".join(f"{dem['rebuf_re'][w][e]} {dem['rebuf_im'][w][e]}" for e in range(8))
        lines.append(f"{w} {pairs}")
    if end == 2:
        return lines, out
    ident = out["sss"]
    lines.append(f"sss {ident['nid']} {ident['sss_metric']} {ident['second_nid1']} {ident['second_metric']} "
                 f"{ident['second_valid']}")
    if end == 3:
        return lines, out
    det = out["dmrs"]
    lines.append(f"dmrs {det['issb']} {det['residual_cfo']} {det['dmrs_metric']} {det['signal_power']} "
                 f"{det['noise_power']} {det['power_exp']}")
    lines.append("soft " + " ".join(str(int(v)) for v in det["soft"]))
    rsrp, rssi, sinr, count = table.update(measurement_input(cand, out), MEAS_JOB, commit=True)
    lines.append(f"meas {rsrp} {rssi} {sinr} {count}")
    return lines, out


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--trials", type=int, required=True)
    parser.add_argument("--thresholds", help="file written by calibrate.py; without it, one trial per end")
    args = parser.parse_args(argv)

    if args.thresholds:
        with open(args.thresholds, encoding="utf-8") as handle:
            calibrated = tuple(json.load(handle)["configs"][f"fixed_{ANTENNAS}"]["thresholds"])
    table = meas.MeasTable(ANTENNAS)
    grid = trials.QUANT_SNR_DB
    ends = {}
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{args.trials}\n")
        for number in range(args.trials):
            if args.thresholds:
                thresholds = calibrated
            else:
                thresholds = SHORT_THRESHOLDS[number % len(SHORT_THRESHOLDS)]
            lines, out = trial_lines(number, grid[number % len(grid)], thresholds, table)
            handle.write("\n".join(lines) + "\n")
            ends[out["end"]] = ends.get(out["end"], 0) + 1
    print(f"{args.trials} trials written to {args.out}: "
          + ", ".join(f"{count} {end}" for end, count in sorted(ends.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
