import json
import os
import subprocess
import sys
import unittest

import numpy as np

from ffmodel import block, jobs
from ffwave.__main__ import main as ffwave_main

HERE = os.path.dirname(os.path.abspath(__file__))
WORK = os.environ.get("FFMODEL_WORK", os.path.join(HERE, "..", "..", "..", "build", "model", "work"))

CASE = {
    "name": "model_block", "seed": 3, "build": "default",
    "wave": {"scs_khz": 15, "decimation": 0, "antennas": 2, "samples": 80000, "frame_start": 3000,
             "period_ms": 5, "f0_hz": 2_100_000_000, "snr_db": 15, "level": 0.25,
             "cells": [{"nid": 211, "ssb_indices": [0, 3], "cfo_sc": 0.08},
                       {"nid": 874, "ssb_indices": [5], "power_db": -2, "cfo_sc": -0.15, "delay": 40}]},
    "jobs": [
        {"type": "tracking", "job_id": 21, "num_periods": 2, "exp_floor": 4,
         "cells": [{"cell": 0, "ssb_index": 0}, {"cell": 0, "ssb_index": 3}, {"cell": 1, "ssb_index": 5}]},
        {"type": "raw", "job_id": 22, "words": {"0": 0x0016_0004, "1": 0x0100_0000}},
        {"type": "initial", "job_id": 23, "raster_count": 0},
        {"type": "neighbour", "job_id": 24, "window_offset": 100},
        {"type": "tracking", "job_id": 25, "cells": [{"cell": 0, "ssb_index": 0}], "set_bits": {"0": 0x10}},
        {"type": "tracking", "job_id": 26, "cells": [{"cell": 0, "ssb_index": 0}], "words": {"1": 0x0100_0005}},
        {"type": "tracking", "job_id": 27, "cells": [{"cell": 0, "ssb_index": 0}], "words": {"6": 9}},
        {"type": "tracking", "job_id": 28, "num_periods": 0, "cells": [{"cell": 0, "ssb_index": 0}]},
        {"type": "tracking", "job_id": 29, "lead": 45000, "cells": [{"cell": 0, "ssb_index": 0}],
         "words": {"8": 211 | 9 << 16}},
    ],
}
EXPECTED_STATUS = {21: 0, 22: 2, 23: 2, 24: 2, 25: 2, 26: 2, 27: 2, 28: 2, 29: 0}


def read_records(path):
    values, masks = [], []
    with open(path, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    lines = [line for line in lines if line]
    assert len(lines) % 16 == 0
    for line in lines:
        value, mask = line.split(" ")
        assert len(value) == 8 and len(mask) == 8
        values.append(int(value, 16))
        masks.append(int(mask, 16))
    return np.array(values).reshape(-1, 16), np.array(masks).reshape(-1, 16)


class BlockTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.folder = os.path.abspath(os.path.join(WORK, "block"))
        os.makedirs(cls.folder, exist_ok=True)
        case_path = os.path.join(cls.folder, "case.json")
        with open(case_path, "w", encoding="utf-8") as handle:
            json.dump(CASE, handle)
        if ffwave_main([case_path, "--out", cls.folder]) != 0:
            raise RuntimeError("ffwave failed")
        expected_dir = os.path.join(cls.folder, "expected")
        command = [sys.executable, "-m", "ffmodel", os.path.join(cls.folder, "program.json"), "--out", expected_dir]
        env = dict(os.environ, PYTHONPATH=os.path.join(HERE, ".."))
        cls.cli = subprocess.run(command, capture_output=True, text=True, env=env)
        cls.values, cls.masks = read_records(os.path.join(expected_dir, "records.hex"))
        with open(os.path.join(expected_dir, "soft.hex"), encoding="ascii") as handle:
            cls.soft = [int(line, 16) for line in handle.read().split()]
        with open(os.path.join(cls.folder, "truth.json"), encoding="utf-8") as handle:
            cls.truth = json.load(handle)

    def test_cli(self):
        self.assertEqual(self.cli.returncode, 0, self.cli.stderr)

    def completions(self):
        return [r for r in range(self.values.shape[0]) if self.values[r, 0] & 0xF == 2]

    def test_one_completion_per_job_in_order(self):
        done = self.completions()
        self.assertEqual(len(done), len(CASE["jobs"]))
        for number, row in enumerate(done):
            record = self.values[row]
            self.assertEqual(record[0] >> 16, CASE["jobs"][number]["job_id"])
            self.assertEqual(record[7], number % 8)
            self.assertEqual((record[0] >> 4) & 0xF, EXPECTED_STATUS[record[0] >> 16])

    def test_count_identity(self):
        cells = 0
        for row in range(self.values.shape[0]):
            record = self.values[row]
            if record[0] & 0xF == 1:
                cells += 1
                self.assertEqual(record[9], row % 16)
                continue
            created, reported = record[1] & 0xFFFF, record[1] >> 16
            failed, duplicate = record[2] & 0xFFFF, record[2] >> 16
            dropped, aborted = record[3] & 0xFFFF, record[3] >> 16
            skipped = record[4] >> 16
            self.assertEqual(created, reported + failed + duplicate + dropped + aborted)
            self.assertEqual(reported, cells)
            job = CASE["jobs"][self.completions().index(row)]
            if (record[0] >> 4) & 0xF == jobs.STATUS_DONE and job["type"] == "tracking":
                self.assertEqual(created + skipped, len(job["cells"]) * job.get("num_periods", 1))
            elif (record[0] >> 4) & 0xF != jobs.STATUS_DONE:
                self.assertEqual(created, 0)
            cells = 0

    def test_cell_records_match_truth(self):
        ssbs = [s for s in self.truth["ssbs"] if s["complete"]]
        rows = [r for r in range(self.values.shape[0]) if self.values[r, 0] & 0xF == 1]
        rows_first_job = [r for r in rows if r < self.completions()[0]]
        self.assertEqual(len(rows_first_job), 6)
        for number, row in enumerate(rows):
            record = self.values[row]
            nid = record[1] & 0x3FF
            ssb_index = (record[1] >> 10) & 0x3F
            timing = int(record[2]) | int(record[3] & 0xFFFF) << 32
            match = [s for s in ssbs if s["nid"] == nid and s["ssb_index"] == ssb_index
                     and abs(s["pss_start"] - timing) <= 2]
            self.assertEqual(len(match), 1, (nid, ssb_index, timing))
            self.assertEqual((record[1] >> 16) & 1, 1)
            if row < self.completions()[0]:
                tracked = [c for c in CASE["jobs"][0]["cells"]
                           if CASE["wave"]["cells"][c["cell"]]["nid"] == nid and c["ssb_index"] == ssb_index]
                self.assertEqual((record[1] >> 21) & 7, CASE["jobs"][0]["cells"].index(tracked[0]))
                self.assertEqual(record[1] >> 24, 1 + number // 3)
            self.assertEqual((record[1] >> 18) & 7, match[0]["ibar"])
            soft = np.array(self.soft[864 * number:864 * (number + 1)])
            signed = np.where(soft >= 128, soft - 256, soft)
            self.assertTrue(np.all((signed >= -32) & (signed <= 31)))
            bits = np.array(match[0]["pbch_bits"])
            self.assertEqual(int(np.sum((signed < 0) != (bits == 1))), 0)
            cfo = int(record[4]) - (1 << 32) if record[4] >> 31 else int(record[4])
            cell = [c for c in CASE["wave"]["cells"] if c["nid"] == nid][0]
            self.assertLess(abs(cfo / 4096.0 - cell["cfo_sc"]), 0.01)

    def test_final_registers(self):
        with open(os.path.join(self.folder, "expected", "registers.hex"), encoding="ascii") as handle:
            rows = {int(offset, 16): (int(value, 16), int(mask, 16))
                    for offset, value, mask in (line.split() for line in handle if line.strip())}
        self.assertEqual(rows[0x00C], (0x10, 0xFFFF_FFFF))
        self.assertEqual(rows[0x020], (len(CASE["jobs"]) % 8, 0xFFFF_FFFF))
        self.assertEqual(rows[0x030][0], self.values.shape[0] % 16)

    def test_soft_file_size(self):
        cells = sum(1 for r in range(self.values.shape[0]) if self.values[r, 0] & 0xF == 1)
        self.assertEqual(len(self.soft), 864 * cells)

    def test_min_build_rejects_tracking(self):
        program = json.load(open(os.path.join(self.folder, "program.json"), encoding="utf-8"))
        program["build"] = {"rx2": False, "fr2": False, "track": False}
        program["antennas"] = 1
        model = block.BlockModel(program, self.folder)
        expected = model.run()
        statuses = [(values[0] >> 4) & 0xF for values, _ in expected.records]
        self.assertEqual(statuses[0], jobs.STATUS_UNSUPPORTED)
        self.assertEqual(len(expected.soft), 0)
        self.assertEqual(statuses[-1], jobs.STATUS_MALFORMED)

    def test_failed_candidate(self):
        # SSB index 9 has no table entry, so the window holds no SSB
        last = self.values[self.completions()[-1]]
        self.assertEqual(last[1] & 0xFFFF, 1)
        self.assertEqual(last[1] >> 16, 0)
        self.assertEqual(last[2] & 0xFFFF, 1)


if __name__ == "__main__":
    unittest.main()


TRACK_ABORT_CASE = {
    "name": "model_track_abort", "seed": 611, "build": "default",
    "wave": {"scs_khz": 240, "decimation": 0, "antennas": 2, "samples": 27000, "frame_start": 0,
             "period_ms": 20, "f0_hz": 39_000_120_000, "ssb_offset_hz": 0.0, "channel": "three_path",
             "snr_db": 12.0, "level": 0.1, "cells": [{"nid": 412, "ssb_indices": [0, 1, 4, 8, 12], "cfo_sc": -0.3}]},
    "jobs": [
        {"type": "tracking", "job_id": 31, "cells": [{"cell": 0, "ssb_index": 0}, {"cell": 0, "ssb_index": 1},
                                                     {"cell": 0, "ssb_index": 4}]},
        {"type": "tracking", "job_id": 32, "cells": [{"cell": 0, "ssb_index": 8}, {"cell": 0, "ssb_index": 12}]},
    ],
}


class TrackingAbortTest(unittest.TestCase):
    """ABORT and failed record writes in a tracking job of three entries, followed by a job of two."""

    @classmethod
    def setUpClass(cls):
        cls.folder = os.path.abspath(os.path.join(WORK, "track_abort"))
        os.makedirs(cls.folder, exist_ok=True)
        case_path = os.path.join(cls.folder, "case.json")
        with open(case_path, "w", encoding="utf-8") as handle:
            json.dump(TRACK_ABORT_CASE, handle)
        if ffwave_main([case_path, "--out", cls.folder]) != 0:
            raise RuntimeError("ffwave failed")
        with open(os.path.join(cls.folder, "program.json"), encoding="utf-8") as handle:
            cls.program = json.load(handle)
        with open(os.path.join(cls.folder, "truth.json"), encoding="utf-8") as handle:
            cls.pss = [ssb["pss_start"] for ssb in json.load(handle)["ssbs"]]
        cls.plain = cls.run_with()

    @classmethod
    def run_with(cls, **extra):
        expected = block.BlockModel(dict(cls.program, **extra), cls.folder).run()
        values = [record for record, _ in expected.records]
        return values, expected

    @staticmethod
    def counts(completion):
        return (completion[1] & 0xFFFF, completion[1] >> 16, completion[2] & 0xFFFF, completion[3] & 0xFFFF,
                completion[3] >> 16, completion[4] >> 16)

    def aborted(self, at):
        return self.run_with(actions=[{"action": "abort", "at": at}])

    def test_before_the_first_window(self):
        values, _ = self.aborted(self.pss[0] - 1200)
        self.assertEqual((values[0][0] >> 4) & 0xF, jobs.STATUS_ABORTED)
        self.assertEqual(self.counts(values[0]), (0, 0, 0, 0, 0, 0))
        # the next job's records are those of the run without the abort
        plain, _ = self.plain
        for got, want in zip(values[1:], plain[4:]):
            self.assertEqual(got[:9], want[:9])
            self.assertEqual(got[10:], want[10:])

    def test_window_open_and_candidate_in_flight(self):
        values, _ = self.aborted(self.pss[1] + 400)
        self.assertEqual(self.counts(values[0]), (2, 0, 0, 0, 2, 0))
        values, _ = self.aborted(self.pss[1] + 1600)
        self.assertEqual(values[0][0] & 0xF, 1)
        self.assertEqual(self.counts(values[1]), (2, 1, 0, 0, 1, 0))

    def test_abort_near_an_end_is_refused(self):
        for after in (1200, 2000):
            with self.assertRaises(block.ModelError):
                self.aborted(self.pss[1] + after)

    def test_abort_after_the_last_job_is_discarded(self):
        values, _ = self.aborted(self.pss[4] + 20000)
        self.assertEqual(values, self.plain[0])

    def test_failed_record_write(self):
        values, expected = self.run_with(bus_errors=[{"kind": "record", "index": 1}])
        self.assertEqual([record[0] & 0xF for record in values], [1, 2, 1, 1, 2])
        self.assertEqual((values[1][0] >> 4) & 0xF, jobs.STATUS_BUS_ERROR)
        self.assertEqual(self.counts(values[1]), (2, 1, 0, 0, 1, 0))
        registers = {name: value for name, value, _ in expected.registers}
        self.assertEqual(registers["CNT_BUS_ERROR"], 1)
        self.assertEqual(registers["RES_PI"], 5)

    def test_failed_completion_write(self):
        # the first job's completion takes entry 3, after its three cell records
        values, expected = self.run_with(bus_errors=[{"kind": "record", "index": 3}])
        self.assertEqual([record[0] & 0xF for record in values], [1, 1, 1])
        registers = {name: (value, mask) for name, value, mask in expected.registers}
        self.assertEqual(registers["STATUS"], (0x14, 0xFFFF_FFFF))
        self.assertEqual(registers["RES_PI"][0], 3)
        self.assertEqual(registers["JOB_CI"][0], 0)
        self.assertEqual(registers["CNT_BUS_ERROR"][0], 1)


class CellsWantedTest(unittest.TestCase):
    """CELLS_WANTED of 1 to 32 in search jobs; tracking jobs do not check it."""

    BUILD = {"rx2": True, "fr2": True, "track": True}

    def decoded(self, job_type, cells_wanted):
        words = [0] * 32
        words[0] = job_type | 0x0042 << 16
        words[1] = 4 | 1 << 24
        words[3] = cells_wanted << 24
        if job_type == jobs.INITIAL:
            words[6] = 1
        elif job_type == jobs.NEIGHBOUR:
            words[7] = 100
        else:
            words[6] = 1
        return jobs.decode(words, 0, self.BUILD)

    def test_search_jobs(self):
        for job_type in (jobs.INITIAL, jobs.NEIGHBOUR):
            for value, status in ((0, jobs.STATUS_MALFORMED), (1, jobs.STATUS_DONE), (32, jobs.STATUS_DONE),
                                  (33, jobs.STATUS_MALFORMED), (255, jobs.STATUS_MALFORMED)):
                job = self.decoded(job_type, value)
                self.assertEqual(job.status, status, (job_type, value, job.reason))
                if status == jobs.STATUS_MALFORMED:
                    self.assertEqual(job.reason, "CELLS_WANTED")

    def test_tracking_jobs(self):
        for value in (0, 33, 255):
            self.assertEqual(self.decoded(jobs.TRACKING, value).status, jobs.STATUS_DONE)
