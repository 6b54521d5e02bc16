"""python -m ffmodel PROGRAM --out DIR: expected records, soft bits and registers of a case."""

import argparse
import json
import os
import sys

from .block import ModelError, run_program


def event_sample(program, name):
    """Timebase of a named event of the program, or a number given directly."""
    events = program.get("events", {})
    if name in events:
        return int(events[name])
    try:
        return int(name, 0)
    except ValueError:
        raise ModelError(f"the program has no event '{name}' (events: {', '.join(events) or 'none'})") from None


def bus_error(text):
    """KIND:INDEX[:BEATS] of the command line as an entry of the program's bus_errors."""
    parts = text.split(":")
    if len(parts) not in (2, 3):
        raise ModelError(f"bus error '{text}' is not KIND:INDEX or KIND:INDEX:BEATS")
    entry = {"kind": parts[0], "index": int(parts[1], 0)}
    if len(parts) == 3:
        entry["beats"] = int(parts[2], 0)
    return entry


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ffmodel")
    parser.add_argument("program", help="program.json written by ffwave")
    parser.add_argument("--out", required=True, help="folder for the expected files")
    parser.add_argument("--abort", metavar="EVENT", action="append", default=[],
                        help="firmware writes CTRL.ABORT at this event (a name of the program's events or a sample)")
    parser.add_argument("--enable-clear", metavar="EVENT", action="append", default=[],
                        help="firmware clears CTRL.ENABLE at this event and sets it again after the completion")
    parser.add_argument("--bus-error", metavar="KIND:INDEX[:BEATS]", action="append", default=[],
                        help="a write of the record (record) or soft bits (soft) at result ring entry INDEX fails "
                             "once, or the read of the descriptor at job ring index INDEX (descriptor) fails on "
                             "the beats of the mask BEATS (all eight when not given)")
    parser.add_argument("--verbose", action="store_true", help="print every candidate and note")
    args = parser.parse_args(argv)
    for name in ("records.hex", "soft.hex", "registers.hex", "notes.txt"):
        stale = os.path.join(args.out, name)
        if os.path.exists(stale):
            os.remove(stale)
    try:
        with open(args.program, encoding="utf-8") as handle:
            program = json.load(handle)
        actions = list(program.get("actions", []))
        for kind, names in (("abort", args.abort), ("enable_clear", args.enable_clear)):
            actions.extend({"action": kind, "at": event_sample(program, name)} for name in names)
        program["actions"] = actions
        errors = list(program.get("bus_errors", []))
        errors.extend(bus_error(text) for text in args.bus_error)
        program["bus_errors"] = errors
        expected = run_program(program, os.path.dirname(os.path.abspath(args.program)), args.out)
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
