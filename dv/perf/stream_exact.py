"""Top-level search cases of the acceptance trials, and their run against the bit-accurate model."""

import argparse
import concurrent.futures
import json
import pathlib
import re
import subprocess
import sys
import time

import numpy as np

import trials
from ffmodel import ingress, search
from ffmodel.block import ModelError, run_program
from ffwave import beats
from ffwave.program import SCS_CODE, Program

ANTENNAS = 2
SCALE = 1 << trials.DEC_STAGES
BLOCK_SAMPLES = trials.BLOCK * SCALE
WARMUP = ingress.warmup_samples(trials.DEC_STAGES)
DELAY = ingress.group_delay(trials.DEC_STAGES)
SEARCH_LEAD = 512 * SCALE + WARMUP + 32
SEARCH_TAIL = 768 * SCALE + DELAY
EDGE = search.EDGE_SAMPLES
PRESENT = -(-search.PRESENT_CYCLES * SCALE // search.CYCLES_PER_SAMPLE[SCS_CODE[trials.SCS_KHZ]])
SOFT_BITS = 864
JOB_ID_BASE = 0x5E00

# stream layout around the trial, in blocks of input samples
LEAD_BLOCKS = 0
TAIL_BLOCKS = 8
JOB_START = 3712
SIM_CYCLES = 2_000_000
SIM_TIMEOUT = 1800


class Geometry:
    """Neighbour job whose search processes exactly the trial's blocks, moved by the lead."""

    def __init__(self, lead_blocks):
        self.lead = lead_blocks * BLOCK_SAMPLES
        first = trials.first_search_block() + lead_blocks
        last = trials.LAST_SEARCH_BLOCK + lead_blocks

        # the run's first whole block is first - 1, which only gives the history of block first
        low = BLOCK_SAMPLES * (first - 2) - WARMUP + 1
        high = BLOCK_SAMPLES * (first - 1) - WARMUP - EDGE
        on = max(low, JOB_START - SEARCH_LEAD)
        on += (-(on + SEARCH_LEAD)) % SCALE
        if on > high:
            raise ValueError(f"no search start for a lead of {lead_blocks} blocks")
        self.window_start = on + SEARCH_LEAD
        self.window_offset = (self.window_start - JOB_START) // SCALE

        # the run's last processed block is last
        stop_high = SCALE * (trials.BLOCK * (last + 1) + trials.BLOCK - 2) - EDGE
        stop_low = SCALE * (trials.BLOCK * last + trials.BLOCK - 2) + PRESENT + 1
        stop = stop_high - (stop_high - self.window_start - SEARCH_TAIL) % SCALE
        if stop < stop_low:
            raise ValueError(f"no search stop for a lead of {lead_blocks} blocks")
        self.window_length = (stop - self.window_start - SEARCH_TAIL) // SCALE

        # SSB-rate indices of the stream whose timing phase lies in the window
        grid = (JOB_START + DELAY) >> trials.DEC_STAGES
        self.admit_first = grid + self.window_offset
        self.admit_last = self.admit_first + self.window_length - 1

    def admits(self, coarse):
        return self.admit_first <= coarse + self.lead // SCALE <= self.admit_last


def trial_of(number):
    snr_db = trials.QUANT_SNR_DB[number % len(trials.QUANT_SNR_DB)]
    return trials.make_trial(trials.SET_QUANT, ANTENNAS, number, snr_db)


def case_of(number, trial, geometry, thresholds):
    phase_word = trial.symbol_phase | trials.EXP_FLOOR << 16 | trials.CELLS_WANTED << 24
    return {
        "name": f"trial_{number:03d}",
        "wave": {"scs_khz": trials.SCS_KHZ, "decimation": trials.DEC_STAGES, "antennas": ANTENNAS,
                 "period_ms": 5 << trials.PERIOD_CODE, "cells": [{"nid": trial.nid}]},
        "jobs": [{"type": "neighbour", "job_id": JOB_ID_BASE + number, "num_periods": 1,
                  "retry": trials.RETRY_BUDGET, "start": JOB_START, "window_offset": geometry.window_offset,
                  "window_length": geometry.window_length,
                  "words": {"2": trial.nco_step, "3": phase_word}}],
        "registers": {"THR_PSS_QUALITY": int(thresholds[0]), "THR_SSS": int(thresholds[1]),
                      "THR_DMRS": int(thresholds[2]), "FINE_SYNC": trials.FINE_SYNC,
                      "INGRESS": trials.HEADROOM, "SEARCH_CFAR": trials.SEARCH_CFAR,
                      "SEARCH_DISPATCH": trials.SEARCH_DISPATCH, "SEARCH_DOMINANCE": trials.SEARCH_DOMINANCE,
                      "SEARCH_MERGE": trials.SEARCH_MERGE},
    }


def write_stream(folder, trial, geometry):
    tail = TAIL_BLOCKS * BLOCK_SAMPLES
    quantized = np.zeros((ANTENNAS, geometry.lead + trial.samples.shape[1] + tail, 2), dtype=np.int64)
    quantized[:, geometry.lead:geometry.lead + trial.samples.shape[1]] = trial.samples
    beats.write(folder / "beats.hex", quantized)

    # the SSB as the testbench matches records to it
    ssb = trial.pss_start + geometry.lead // SCALE
    pss = ssb * SCALE - DELAY
    last = ssb + 3 * trials.SYMBOL + trials.BLOCK - 1
    with open(folder / "ssbs.txt", "w", encoding="ascii") as handle:
        handle.write(f"0 {trial.nid} {trial.ibar} {pss} {last * SCALE - DELAY} {last}\n")


def acceptance(trial, thresholds):
    """Dispatches and reports of the trial as the acceptance measurements take them."""
    out = trials.presented(trial)
    requests = trials.dispatches(trials.search_blocks(out, ANTENNAS))
    found = trials.run_fixed(trial)
    kept = trials.reported(found, thresholds)
    return [int(r["coarse_timing"]) for r in requests], [summary(e) for e in kept]


def summary(entry):
    return [int(entry[key]) for key in ("nid", "fine_timing", "quality", "sss", "dmrs", "cfo")]


def make_case(task):
    number, root, lead_blocks, thresholds = task
    geometry = Geometry(lead_blocks)
    trial = trial_of(number)
    folder = pathlib.Path(root) / f"trial_{number:03d}"
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*"):
        if stale.is_file():
            stale.unlink()
    meta = {"trial": number, "seed": trial.seed, "snr_db": trial.snr_db, "nid": trial.nid,
            "pss_start": trial.pss_start, "lead": geometry.lead, "status": "ok", "reason": ""}
    try:
        coarse, kept = acceptance(trial, thresholds)
        meta["dispatches"] = coarse
        meta["acceptance_reports"] = kept
        outside = [c for c in coarse if not geometry.admits(c)]
        if outside:
            raise ModelError(f"dispatches at {outside} lie outside the job's timing window")
        write_stream(folder, trial, geometry)
        program = Program(case_of(number, trial, geometry, thresholds))
        with open(folder / "program.json", "w", encoding="utf-8") as handle:
            json.dump(program.model_view(), handle, indent=1)
        program.write_testbench(folder / "program.txt")
        expected = run_program(program.model_view(), str(folder), str(folder / "expected"))
        meta["records"] = len(expected.records)
        meta["cells"] = len(expected.soft)
        meta["model_reports"] = [summary({
            "nid": out["sss"]["nid"], "fine_timing": out["sync"]["fine_timing"] - geometry.lead // SCALE,
            "quality": out["sync"]["pss_quality"], "sss": out["sss"]["sss_metric"],
            "dmrs": out["dmrs"]["dmrs_metric"], "cfo": out["sync"]["cfo"] + out["dmrs"]["residual_cfo"]})
            for _, _, out in expected.candidates]
        meta["notes"] = expected.notes
        meta["faithful"] = sorted(kept) == sorted(meta["model_reports"])
    except (ModelError, ValueError, OSError, RuntimeError, KeyError) as error:
        meta["status"] = "not compared"
        meta["reason"] = str(error)
    with open(folder / "trial.json", "w", encoding="utf-8") as handle:
        json.dump(meta, handle, indent=1)
    return meta


def cases(args):
    thresholds = (0, 0, 0)
    if args.thresholds:
        with open(args.thresholds, encoding="utf-8") as handle:
            thresholds = tuple(json.load(handle)["configs"][f"fixed_{ANTENNAS}"]["thresholds"])
    geometry = Geometry(args.lead_blocks)
    print(f"neighbour job: START {JOB_START}, WINDOW_OFFSET {geometry.window_offset}, WINDOW_LENGTH "
          f"{geometry.window_length}, trial stream from input sample {geometry.lead}, thresholds "
          f"{', '.join(str(int(t)) for t in thresholds)}")
    tasks = [(number, args.out, args.lead_blocks, thresholds) for number in range(args.trials)]
    metas = trials.pool_map(make_case, tasks)
    for meta in metas:
        if meta["status"] != "ok":
            print(f"trial {meta['trial']}: not compared, {meta['reason']}")
        elif not meta["faithful"]:
            print(f"trial {meta['trial']}: the acceptance run reports {meta['acceptance_reports']}, the job "
                  f"{meta['model_reports']} (N_ID, fine timing, PSS quality, SSS, DMRS, CFO)")
    ready = sum(meta["status"] == "ok" for meta in metas)
    differ = sum(meta["status"] == "ok" and not meta["faithful"] for meta in metas)
    print(f"{ready} of {len(metas)} trials written to {args.out}, {differ} of them with job reports other than "
          f"the acceptance run's")
    return 0


# testbench log
WORD = r"((?: [0-9a-fx]{8}){16})"
RECORD_ERROR = re.compile(r"ERROR: (.*differs from the model)\n\s+got\s+" + WORD + r"\n\s+expected" + WORD
                          + r"\n\s+mask\s+" + WORD)
CELL_FIELDS = ((0, 0, 4, "TYPE"), (0, 16, 16, "JOB_ID"), (1, 0, 10, "N_ID"), (1, 10, 6, "SSB_INDEX"),
               (1, 16, 1, "INDEX_FULL"), (1, 17, 1, "HALF_FRAME"), (1, 18, 3, "ISSB"), (1, 21, 3, "SLOT"),
               (1, 24, 8, "MEAS_COUNT"), (2, 0, 32, "TIMING_LO"), (3, 0, 16, "TIMING_HI"), (4, 0, 32, "CFO"),
               (5, 0, 16, "RSRP"), (5, 16, 16, "RSSI"), (6, 0, 16, "SINR"), (7, 0, 16, "PSS_QUALITY"),
               (7, 16, 16, "SSS_METRIC"), (8, 0, 16, "DMRS_METRIC"), (8, 16, 16, "PSS_METRIC"),
               (10, 0, 9, "SECOND_NID1"), (10, 9, 1, "SECOND_VALID"), (10, 16, 16, "SECOND_METRIC"))
COMPLETION_FIELDS = ((0, 0, 4, "TYPE"), (0, 4, 4, "STATUS"), (0, 16, 16, "JOB_ID"), (1, 0, 16, "CREATED"),
                     (1, 16, 16, "REPORTED"), (2, 0, 16, "FAILED"), (2, 16, 16, "DUPLICATE"),
                     (3, 0, 16, "DROPPED"), (3, 16, 16, "ABORTED"), (4, 0, 16, "RETIRED"),
                     (4, 16, 16, "SKIPPED"), (7, 0, 12, "JOB_INDEX"))
SIGNED_FIELDS = ("CFO", "RSRP", "RSSI", "SINR")


def first_field(got, expected, mask):
    """Name, expected and seen value of the first differing field of a record error."""
    words = [[int(w, 16) for w in text.split()] for text in (got, expected, mask)]
    fields = COMPLETION_FIELDS if words[1][0] & 0xF == 2 else CELL_FIELDS
    for word, low, width, name in fields:
        bits = ((1 << width) - 1) << low
        seen, want = (words[i][word] & words[2][word] & bits for i in (0, 1))
        if seen != want:
            want, seen = want >> low, seen >> low
            if name in SIGNED_FIELDS:
                want, seen = (value - (value >> (width - 1) << width) for value in (want, seen))
            return name, want, seen
    for word in range(16):
        if (words[0][word] ^ words[1][word]) & words[2][word]:
            return f"word {word}", words[1][word], words[0][word]
    return "none", 0, 0


def simulate(task):
    folder, binary, flags = task
    log = folder / "sim.log"
    command = [binary, "+test=top_program", f"+case={folder}", f"+max_cycles={SIM_CYCLES}", *flags]
    began = time.monotonic()
    try:
        with open(log, "w", encoding="utf-8") as handle:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=SIM_TIMEOUT,
                                    check=False).returncode
    except subprocess.TimeoutExpired:
        status = "time-out"
    except OSError as error:
        status = f"not started ({error})"
    return status, time.monotonic() - began


def verdict(meta, status, text):
    """Records and soft bits compared, mismatches, and the short case of the first one."""
    passed = status == 0 and re.search(r"^TEST PASSED", text, re.M) and not re.search(r"^TEST FAILED", text, re.M)
    errors = re.findall(r"^ERROR: (.*)$", text, re.M)
    if passed and not errors:
        return meta["records"], SOFT_BITS * meta["cells"], 0, ""
    record = RECORD_ERROR.search(text)
    if record and errors and record.group(1) == errors[0]:
        name, want, seen = first_field(*record.group(2, 3, 4))
        first = f"{record.group(1)}: first field {name}, expected {want}, seen {seen}"
    elif errors:
        first = errors[0]
    else:
        first = f"simulation ended with status {status} and no verdict"
    return 0, 0, max(1, len(errors)), first


def run(args):
    root = pathlib.Path(args.cases)
    folders = sorted(root.glob("trial_*"))[:args.trials]
    metas = []
    for folder in folders:
        with open(folder / "trial.json", encoding="utf-8") as handle:
            metas.append(json.load(handle))
    ready = [(folder, meta) for folder, meta in zip(folders, metas) if meta["status"] == "ok"]
    tasks = [(folder, args.binary, args.plusargs) for folder, _ in ready]
    with concurrent.futures.ThreadPoolExecutor(trials.workers()) as pool:
        outcomes = dict(zip([folder for folder, _ in ready], pool.map(simulate, tasks)))

    totals = {"records": 0, "soft": 0, "mismatches": 0, "failed": 0}
    cases_failed = []
    for folder, meta in zip(folders, metas):
        number = meta["trial"]
        if meta["status"] != "ok":
            totals["failed"] += 1
            cases_failed.append(f"trial {number} (seed {meta['seed']}): not compared, {meta['reason']}")
            print(f"trial {number}: not compared, counted as failed")
            continue
        status, seconds = outcomes[folder]
        text = (folder / "sim.log").read_text(encoding="utf-8", errors="replace")
        records, soft, mismatches, first = verdict(meta, status, text)
        totals["records"] += records
        totals["soft"] += soft
        totals["mismatches"] += mismatches
        stimulus = f"seed {meta['seed']}, SNR {meta['snr_db']} dB, N_ID {meta['nid']}, stream {folder / 'beats.hex'}"
        line = f"trial {number}: "
        if first:
            line += f"testbench stopped after {mismatches} of its checks failed"
            cases_failed.append(f"trial {number} ({stimulus}): {first}")
        else:
            line += (f"{records} records ({meta['cells']} cell, 1 completion) and {soft} soft bits compared, "
                     f"0 mismatches")
        if not meta.get("faithful", False):
            line += ", job reports differ from the acceptance run"
            cases_failed.append(f"trial {number} ({stimulus}): the model's job reports {meta['model_reports']}, "
                                f"the acceptance run {meta['acceptance_reports']}")
        if first or not meta.get("faithful", False):
            totals["failed"] += 1
        print(f"{line}, {seconds:.0f} s")
    for line in cases_failed:
        print(f"failed: {line}")
    print(f"{len(folders)} trials, {totals['records']} records and {totals['soft']} soft bits compared, "
          f"{totals['mismatches']} mismatches, {totals['failed']} trials failed")
    if len(folders) != args.trials:
        print(f"TEST FAILED {len(folders)} of {args.trials} trials have cases")
        return 1
    if totals["failed"]:
        print(f"TEST FAILED {totals['failed']} of {len(folders)} trials")
        return 1
    print("TEST PASSED")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    writer = commands.add_parser("cases", help="write a top-level case and the model's records per trial")
    writer.add_argument("--out", required=True)
    writer.add_argument("--trials", type=int, required=True)
    writer.add_argument("--thresholds", help="file written by calibrate.py; without it, all three are zero")
    writer.add_argument("--lead-blocks", type=int, default=LEAD_BLOCKS)
    runner = commands.add_parser("run", help="run the top-level testbench on every case")
    runner.add_argument("--cases", required=True)
    runner.add_argument("--trials", type=int, required=True)
    runner.add_argument("--binary", required=True)
    runner.add_argument("plusargs", nargs="*")
    args = parser.parse_args(argv)
    return cases(args) if args.command == "cases" else run(args)


if __name__ == "__main__":
    sys.exit(main())
