"""Build the beat file, truth, testbench inputs and model program of one case file."""

import argparse
import json
import os
import sys

from . import beats
from .program import Program
from .waveform import generate


def write_events(path, truth):
    """Plain-text SSB list for the testbench, one complete SSB per line."""
    with open(path, "w", encoding="ascii") as handle:
        for ssb in truth["ssbs"]:
            if ssb["complete"]:
                handle.write(
                    f"{ssb['cell']} {ssb['nid']} {ssb['ssb_index']} "
                    f"{ssb['pss_start']} {ssb['last_sample']} {ssb['ring_last']}\n"
                )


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
