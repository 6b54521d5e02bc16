"""Build the beat file, truth, testbench inputs and model program of one case file."""

import argparse
import json
import os
import sys

import numpy as np

from . import beats
from .frame import SSB_LAST, Numerology
from .program import Program
from .waveform import generate

# seeds of the segments after the first, which keeps the seed of the case
SEGMENT_SEED_STEP = 7919


def write_events(path, truth):
    """Plain-text SSB list for the testbench, one complete SSB per line."""
    with open(path, "w", encoding="ascii") as handle:
        for ssb in truth["ssbs"]:
            if ssb["complete"]:
                handle.write(
                    f"{ssb['cell']} {ssb['nid']} {ssb['ssb_index']} "
                    f"{ssb['pss_start']} {ssb['last_sample']} {ssb['ring_last']}\n"
                )


def append_segments(quantized, truth, segments, seed):
    """Streams of further waves after the first, at its input rate, with their SSBs in the stream's samples."""
    parts = [quantized]
    start = truth["samples"]
    cells = len(truth["cells"])
    truth["segments"] = [{"start": 0, "scs_khz": truth["scs_khz"], "decimation": truth["decimation"]}]
    for number, wave in enumerate(segments, start=1):
        part, part_truth = generate(wave, seed + SEGMENT_SEED_STEP * number)
        if part_truth["sample_rate"] != truth["sample_rate"] or part_truth["antennas"] != truth["antennas"]:
            raise ValueError(f"segment {number} differs from the first in input rate or antennas")
        num = Numerology(part_truth["scs_khz"], part_truth["decimation"], part_truth["ssb_case"],
                         part_truth["lmax"])
        for ssb in part_truth["ssbs"]:
            ssb["cell"] += cells
            for key in ("pss_start", "last_sample", "nominal_pss_start"):
                ssb[key] += start
            ssb["ring_last"] = num.ring_index(ssb["pss_start"]) + SSB_LAST
            truth["ssbs"].append(ssb)
        truth["cells"].extend(part_truth["cells"])
        truth["saturated"] += part_truth["saturated"]
        truth["segments"].append({"start": start, "scs_khz": part_truth["scs_khz"],
                                  "decimation": part_truth["decimation"], "scale": part_truth["scale"]})
        parts.append(part)
        cells += len(part_truth["cells"])
        start += part_truth["samples"]
    truth["samples"] = start
    return np.concatenate(parts, axis=1), truth


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ffwave")
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, help="override the case seed")
    parser.add_argument("--no-symbol-phase", action="store_true",
                        help="omit the per-symbol carrier phase")
    args = parser.parse_args(argv)

    with open(args.case, encoding="utf-8") as handle:
        case = json.load(handle)
    wave = dict(case["wave"])
    if args.no_symbol_phase:
        wave["symbol_phase"] = False
    seed = args.seed if args.seed is not None else int(case["seed"])

    quantized, truth = generate(wave, seed)
    if case.get("segments"):
        quantized, truth = append_segments(quantized, truth, case["segments"], seed)
    truth["case"] = case.get("name", os.path.splitext(os.path.basename(args.case))[0])

    os.makedirs(args.out, exist_ok=True)
    count = beats.write(os.path.join(args.out, "beats.hex"), quantized)
    truth["beats"] = count
    with open(os.path.join(args.out, "truth.json"), "w", encoding="utf-8") as handle:
        json.dump(truth, handle, indent=1)
    write_events(os.path.join(args.out, "ssbs.txt"), truth)

    program = Program(case)
    with open(os.path.join(args.out, "program.json"), "w", encoding="utf-8") as handle:
        json.dump(program.model_view(truth), handle, indent=1)
    program.write_testbench(os.path.join(args.out, "program.txt"), truth)
    if truth["saturated"]:
        print(f"ffwave: {truth['saturated']} saturated sample components", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
