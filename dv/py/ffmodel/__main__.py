"""python -m ffmodel PROGRAM --out DIR: expected records, soft bits and registers of a case."""

import argparse
import os
import sys

from .block import ModelError, run_file


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ffmodel")
    parser.add_argument("program", help="program.json written by ffwave")
    parser.add_argument("--out", required=True, help="folder for the expected files")
    parser.add_argument("--verbose", action="store_true", help="print every candidate and note")
    args = parser.parse_args(argv)
    for name in ("records.hex", "soft.hex", "registers.hex", "notes.txt"):
        stale = os.path.join(args.out, name)
        if os.path.exists(stale):
            os.remove(stale)
    try:
        expected = run_file(args.program, args.out)
    except (ModelError, OSError, ValueError, KeyError) as error:
        print(f"ffmodel: {error}", file=sys.stderr)
        return 1
    cells = len(expected.soft)
    completions = len(expected.records) - cells
    print(f"ffmodel: {completions} completions, {cells} cell records written to {args.out}")
    if args.verbose:
        for job_id, cand, out in expected.candidates:
            sync = out["sync"]
            print(f"job {job_id} cell {cand.extra.get('cell')} period {cand.extra.get('period')}: "
                  f"coarse {cand.coarse_timing} fine {sync['fine_timing']} quality {sync['pss_quality']} "
                  f"end {out['end']}")
        for note in expected.notes:
            print(note)
    return 0


if __name__ == "__main__":
    sys.exit(main())
