"""Stimulus and expected unit outputs of the RTL chain testbench, one record per dispatch."""

import argparse
import json
import sys

import trials
from ffmodel import chain, meas, ring
from ffmodel.block import measurement_input

END_CODES = {chain.END_REPORTED: 0, chain.END_FREQ_FAIL: 1, chain.END_IDENTITY_FAIL: 2,
             chain.END_DMRS_FAIL: 3}
ANTENNAS = 2
SLOTS = 8
THRESHOLD_MAX = 65535
RECORD_SPAN = 4096

# thresholds of the short run, one record per end
SHORT_THRESHOLDS = ((0, 0, 0), (0, 0, 0), (THRESHOLD_MAX, 0, 0), (0, THRESHOLD_MAX, 0),
                    (0, 0, THRESHOLD_MAX))
MEAS_JOB = {"lmax": trials.LMAX, "scs_code": 1, "period_code": trials.PERIOD_CODE, "dec_stages": 0}


def record_lines(record, trial, out, request, thresholds, table):
    """One dispatch of a trial, its samples moved to indices from RECORD_SPAN x record."""
    config = trials.settings(trial, thresholds)
    base = RECORD_SPAN * record
    cand = trials.candidate_of(request, config.half_range)
    held = ring.window(out["ssb_index"], out["ssb_exp"], out["ssb_bad"], out["ssb_mantissa"],
                       cand.window_first, cand.window_last)
    if held["status"] != "complete":
        raise RuntimeError(f"trial {trial.seed}: window {held['status']}")
    result = chain.process(held["re"], held["im"], held["exp"], held["first"] + base,
                           chain.Candidate(coarse_timing=cand.coarse_timing + base,
                                           coarse_cfo=cand.coarse_cfo, nid2=cand.nid2,
                                           window_first=cand.window_first + base,
                                           window_last=cand.window_last + base),
                           config)
    end = END_CODES[result["end"]]

    # whole blocks from the window's first block to the end of its last block
    low = (cand.window_first >> 8) << 8
    high = ((cand.window_last >> 8) + 1) << 8
    keep = [i for i, n in enumerate(out["ssb_index"]) if low <= n < high]
    mantissa = out["ssb_mantissa"]
    lines = [" ".join(str(v) for v in (
        "trial", record, record % SLOTS, *thresholds, config.peak_fraction, config.half_range,
        config.advance, trial.symbol_phase, cand.nid2, cand.coarse_timing + base, cand.coarse_cfo,
        cand.window_first + base, cand.window_last + base, len(keep)))]
    for n in keep:
        lines.append(" ".join(str(int(v)) for v in (
            out["ssb_index"][n] + base, out["ssb_exp"][n], int(out["ssb_bad"][n]),
            mantissa[0, 0, n], mantissa[0, 1, n], mantissa[1, 0, n], mantissa[1, 1, n])))

    lines.append(f"end {end}")
    if end == 1:
        return lines, result
    sync = result["fine_sync"]
    lines.append(f"sync {sync['fine_timing']} {sync['cfo']} {sync['pss_quality']}")
    dem = result["demod"]
    words = [w for w in range(ANTENNAS * 128) if dem["written"][w]]
    lines.append(f"demod {dem['re_exp']} {dem['pss_metric']} {dem['rssi_energy']} {dem['rssi_exp']} {len(words)}")
    for w in words:
        pairs = " ".join(f"{dem['rebuf_re'][w][e]} {dem['rebuf_im'][w][e]}" for e in range(8))
        lines.append(f"{w} {pairs}")
    if end == 2:
        return lines, result
    ident = result["sss"]
    # the SSS detector passes the cell timing of a measured candidate in place of the fine timing
    lines.append(f"sss {ident['nid']} {ident['sss_metric']} {ident['second_nid1']} {ident['second_metric']} "
                 f"{ident['second_valid']} {result['sync']['fine_timing'] & 0xFFFF_FFFF}")
    if end == 3:
        return lines, result
    det = result["dmrs"]
    lines.append(f"dmrs {det['issb']} {det['residual_cfo']} {det['dmrs_metric']} {det['signal_power']} "
                 f"{det['noise_power']} {det['power_exp']}")
    lines.append("soft " + " ".join(str(int(v)) for v in det["soft"]))
    moved = chain.Candidate(coarse_timing=cand.coarse_timing + base, coarse_cfo=cand.coarse_cfo,
                            nid2=cand.nid2)
    # the testbench holds the timebase at 0, so the extended timing is the fine timing sign-extended
    fine = result["sync"]["fine_timing"] & 0xFFFF_FFFF
    extended = (fine - ((fine >> 31) << 32)) & ((1 << 48) - 1)
    rsrp, rssi, sinr, count = table.update(measurement_input(moved, result, extended), MEAS_JOB, commit=True)
    lines.append(f"meas {rsrp} {rssi} {sinr} {count}")
    return lines, result


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--trials", type=int, required=True,
                        help="trials of the quantization set, or records when no thresholds are given")
    parser.add_argument("--thresholds", help="file written by calibrate.py; without it, one record per end")
    args = parser.parse_args(argv)

    if args.thresholds:
        with open(args.thresholds, encoding="utf-8") as handle:
            calibrated = tuple(json.load(handle)["configs"][f"fixed_{ANTENNAS}"]["thresholds"])
    table = meas.MeasTable(ANTENNAS)
    grid = trials.QUANT_SNR_DB
    ends = {}
    records = []
    empty = 0
    number = 0
    while (number < args.trials) if args.thresholds else (len(records) < args.trials):
        trial = trials.make_trial(trials.SET_QUANT, ANTENNAS, number, grid[number % len(grid)])
        out = trials.presented(trial)
        requests = trials.dispatches(trials.search_blocks(out, ANTENNAS))
        if not requests:
            empty += 1
        number += 1
        for request in requests:
            if not args.thresholds and len(records) == args.trials:
                break
            record = len(records)
            thresholds = calibrated if args.thresholds else SHORT_THRESHOLDS[record % len(SHORT_THRESHOLDS)]
            lines, result = record_lines(record, trial, out, request, thresholds, table)
            records.append(lines)
            ends[result["end"]] = ends.get(result["end"], 0) + 1
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(records)}\n")
        for lines in records:
            handle.write("\n".join(lines) + "\n")
    print(f"{number} trials gave {len(records)} dispatches ({empty} trials without one), written to "
          f"{args.out}: " + ", ".join(f"{count} {end}" for end, count in sorted(ends.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
