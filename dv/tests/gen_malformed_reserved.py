#!/usr/bin/env python3
"""Write the case of top_malformed_reserved: a walk of the reserved bits of the job descriptor.

The field tables of the interface specification (Job descriptor) give the
reserved bits written here. Every descriptor of the walk is well formed apart
from one reserved bit, so each completes with status malformed only through
that bit:

- every reserved bit of the common words 0, 1, 3 and 5, taking the three job
  types in turn;
- every reserved bit of the words of each type that also carry a field: words
  6 and 8 of an initial job, words 6 and 7 of a neighbour job, words 6 and 7 of
  a tracking job, and the 16 reserved bits of the first word of a cell, cell c
  taking every eighth bit from c on, in a tracking job of eight cells;
- one bit of every wholly reserved word of the initial and the neighbour job,
  bit (5 x word) mod 32.

Two well-formed jobs come first: a neighbour job that finds the first cell of
the stream, and a tracking job of the second cell with NUM_CELLS 1 whose
words of cells 1 to 7 are set, which the specification says are ignored.

The case file is generated: run this script from the top of the tree to
write dv/tests/cases/malformed_reserved_240k.json, and commit both.
"""

import json
import pathlib

CASE = pathlib.Path(__file__).resolve().parent / "cases" / "malformed_reserved_240k.json"

# bits that carry a field, from the tables of the interface specification
COMMON = {0: 0xFFFF_000F, 1: 0xFF0F_1F77, 3: 0xFF0F_FFFF, 5: 0x0000_FFFF}
INITIAL = {6: 0x0000_FFFF, 8: 0x0000_FFFF}
NEIGHBOUR = {6: 0x00FF_FFFF, 7: 0x00FF_FFFF}
TRACKING = {6: 0x0000_000F, 7: 0x0000_0000}
CELL_WORD0 = 0x003F_03FF
CELLS = 8
FIRST_CELL_WORD = 8

FIRST_JOB_ID = 0x5200


def reserved_bits(mask):
    return [bit for bit in range(32) if not mask >> bit & 1]


def template(kind, job_id):
    if kind == "initial":
        return {"type": "initial", "job_id": job_id, "num_periods": 1, "cells_wanted": 32, "start": 4096}
    if kind == "neighbour":
        return {"type": "neighbour", "job_id": job_id, "num_periods": 1, "cells_wanted": 32, "start": 4096,
                "window_offset": 2752, "window_length": 2600}
    return {"type": "tracking", "job_id": job_id, "num_periods": 1,
            "cells": [{"cell": 1, "ssb_index": 0}] * CELLS}


def walk():
    """(job type, word, bit) of every descriptor of the walk."""
    steps = []
    kinds = ("initial", "neighbour", "tracking")
    turn = 0
    for word, mask in COMMON.items():
        for bit in reserved_bits(mask):
            steps.append((kinds[turn % 3], word, bit))
            turn += 1
    for kind, words in (("initial", INITIAL), ("neighbour", NEIGHBOUR), ("tracking", TRACKING)):
        for word, mask in words.items():
            steps += [(kind, word, bit) for bit in reserved_bits(mask)]
    for number, bit in enumerate(reserved_bits(CELL_WORD0)):
        steps.append(("tracking", FIRST_CELL_WORD + 3 * (number % CELLS), bit))
    for kind, first in (("initial", 9), ("neighbour", 8)):
        steps += [(kind, word, 5 * word % 32) for word in range(first, 32)]
    return steps


def case():
    jobs = []
    control = template("neighbour", FIRST_JOB_ID)
    control["expect"] = [{"cell": 0}]
    jobs.append(control)
    tracked = template("tracking", FIRST_JOB_ID + 1)
    tracked["cells"] = [{"cell": 1, "ssb_index": 0}]
    # the words of cells 1 to 7 lie at and above NUM_CELLS, so every bit of them is ignored
    tracked["set_bits"] = {str(word): 0xFFFF_FFFF for word in range(FIRST_CELL_WORD + 3, 32)}
    jobs.append(tracked)
    for number, (kind, word, bit) in enumerate(walk()):
        job = template(kind, FIRST_JOB_ID + 2 + number)
        job["set_bits"] = {str(word): 1 << bit}
        jobs.append(job)
    return {
        "name": "malformed_reserved_240k",
        "generated_by": "dv/tests/gen_malformed_reserved.py",
        "seed": 24321,
        "wave": {
            "scs_khz": 240,
            "decimation": 0,
            "antennas": 2,
            "frame_start": 0,
            "period_ms": 5,
            "f0_hz": 39000120000,
            "symbol_phase": True,
            "ssb_offset_hz": 0.0,
            "channel": "three_path",
            "snr_db": 12.0,
            "level": 0.1,
            "samples": 32000,
            "cells": [
                {"nid": 488, "ssb_indices": [0], "cfo_sc": -0.4, "delay": 5806},
                {"nid": 100, "ssb_indices": [0], "cfo_sc": 0.2, "delay": 22000},
            ],
        },
        "jobs": jobs,
    }


def main():
    # one line per job keeps the file short enough to read
    content = case()
    jobs = content.pop("jobs")
    head = json.dumps(content, indent=2)[:-2]
    lines = ",\n".join("    " + json.dumps(job) for job in jobs)
    CASE.write_text(f"{head},\n  \"jobs\": [\n{lines}\n  ]\n}}\n")

if __name__ == "__main__":
    main()
