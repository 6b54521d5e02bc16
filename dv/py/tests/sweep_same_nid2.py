"""Model runs of two cells of one N_ID2 over one period, one draw of the channel and noise per seed."""

import argparse
import copy
import json
import multiprocessing
import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from ffmodel import block  # noqa: E402
from ffwave.__main__ import main as ffwave_main  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
CASE = os.path.join(HERE, "..", "..", "tests", "cases", "search_same_nid2_weak_first_30k.json")
# FFT window advance of the reset FINE_SYNC
ADVANCE = 4
CYCLIC_PREFIX = 18


def run_seed(task):
    seed, work, geometry = task
    with open(CASE, encoding="utf-8") as handle:
        case = json.load(handle)
    case = copy.deepcopy(case)
    case["seed"] = seed
    shape(case["wave"], geometry)
    if geometry.get("lone"):
        for job in case["jobs"]:
            job["expect"] = [{"cell": 0}]
    case["name"] = f"sweep_{seed}"
    folder = os.path.join(work, str(seed))
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, "case.json")
    with open(path, "w", encoding="utf-8") as handle:
        json.dump(case, handle)
    try:
        if ffwave_main([path, "--out", folder]) != 0:
            return seed, None, "ffwave failed"
        with open(os.path.join(folder, "program.json"), encoding="utf-8") as handle:
            program = json.load(handle)
        with open(os.path.join(folder, "truth.json"), encoding="utf-8") as handle:
            truth = json.load(handle)
        expected = block.BlockModel(program, folder).run()
    except Exception as error:  # a model error is a failed run
        return seed, None, f"{type(error).__name__}: {error}"
    records = []
    for values, _ in expected.records:
        if values[0] & 0xF != 1:
            continue
        nid = values[1] & 0x3FF
        timing = values[2]
        paths = [s["pss_start"] for s in truth["ssbs"] if s["nid"] == nid]
        if not paths:
            records.append({"nid": nid, "timing": timing, "offset": None, "within": False})
            continue
        path = min(paths, key=lambda p: abs(p - timing))
        offset = timing - path
        within = -CYCLIC_PREFIX + ADVANCE <= offset <= ADVANCE
        records.append({"nid": nid, "timing": timing, "offset": offset, "within": within})
    return seed, records, ""


def shape(wave, geometry):
    """Power, frequency offsets and delay of the weaker cell, or a lone stronger cell."""
    strong, weak = wave["cells"]
    if geometry.get("lone"):
        wave["cells"] = [strong]
    if geometry.get("snr_db") is not None:
        wave["snr_db"] = geometry["snr_db"]
    if geometry.get("power_db") is not None:
        weak["power_db"] = -abs(geometry["power_db"])
    if geometry.get("delay") is not None:
        weak["delay"] = strong["delay"] + geometry["delay"]
    if geometry.get("cfo_strong") is not None:
        strong["cfo_sc"] = geometry["cfo_strong"]
    if geometry.get("cfo_weak") is not None:
        weak["cfo_sc"] = geometry["cfo_weak"]


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--count", type=int, default=449)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--work", default=None)
    parser.add_argument("--power-db", type=float, default=None, help="weaker cell below the stronger one")
    parser.add_argument("--delay", type=int, default=None, help="weaker cell's first path after the stronger one's")
    parser.add_argument("--cfo-strong", type=float, default=None, help="stronger cell's offset in subcarriers")
    parser.add_argument("--cfo-weak", type=float, default=None, help="weaker cell's offset in subcarriers")
    parser.add_argument("--snr-db", type=float, default=None)
    parser.add_argument("--lone", action="store_true", help="the stronger cell alone")
    args = parser.parse_args(argv)
    geometry = {"power_db": args.power_db, "delay": args.delay, "cfo_strong": args.cfo_strong,
                "cfo_weak": args.cfo_weak, "snr_db": args.snr_db, "lone": args.lone}
    work = args.work or tempfile.mkdtemp(prefix="sweep_same_nid2_")
    tasks = [(seed, work, geometry) for seed in range(args.first, args.first + args.count)]
    failed = 0
    empty = 0
    first_outside = 0
    every_outside = 0
    records_total = 0
    by_kind = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for seed, records, error in pool.imap(run_seed, tasks):
            if records is None:
                failed += 1
                print(f"seed {seed}: run failed: {error}", flush=True)
                continue
            text = ", ".join(f"{r['nid']} at {r['offset']:+d}" if r["offset"] is not None else f"{r['nid']} unmatched"
                             for r in records)
            print(f"seed {seed}: {text or 'no record'}", flush=True)
            if not records:
                empty += 1
                continue
            records_total += len(records)
            every_outside += sum(not r["within"] for r in records)
            if not records[0]["within"]:
                first_outside += 1
                kind = (records[0]["nid"], records[0]["offset"])
                by_kind[kind] = by_kind.get(kind, 0) + 1
    runs = args.count - failed
    print(f"{runs} runs, {failed} failed, {empty} without a record")
    print(f"first record outside the tolerance in {first_outside} of {runs - empty}")
    print(f"records outside the tolerance: {every_outside} of {records_total}")
    for (nid, offset), number in sorted(by_kind.items()):
        print(f"  N_ID {nid} at {offset:+d}: {number}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
