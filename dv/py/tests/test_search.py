import json
import os
import unittest

import numpy as np

from ffmodel import block, cand, search, sss
from ffwave.__main__ import main as ffwave_main

HERE = os.path.dirname(os.path.abspath(__file__))
WORK = os.environ.get("FFMODEL_WORK", os.path.join(HERE, "..", "..", "..", "build", "model", "work"))

WAVE = {"scs_khz": 15, "decimation": 0, "antennas": 2, "samples": 84000, "frame_start": 3000,
        "period_ms": 5, "f0_hz": 2_100_000_000, "snr_db": 10, "level": 0.25, "channel": "three_path",
        "cells": [{"nid": 211, "ssb_indices": [0], "cfo_sc": 0.3},
                  {"nid": 874, "ssb_indices": [1], "power_db": -3, "cfo_sc": -0.6}]}
REGISTERS = {"SEARCH_DOMINANCE": 6}
# FFT window advance of the reset FINE_SYNC, which sets the timing tolerance
ADVANCE = 4


def run_case(name, jobs, wave=None, registers=None, seed=7):
    folder = os.path.abspath(os.path.join(WORK, "search", name))
    os.makedirs(folder, exist_ok=True)
    case = {"name": name, "seed": seed, "build": "default", "wave": dict(WAVE, **(wave or {})),
            "registers": dict(REGISTERS, **(registers or {})), "jobs": jobs}
    path = os.path.join(folder, "case.json")
    with open(path, "w", encoding="utf-8") as handle:
        json.dump(case, handle)
    if ffwave_main([path, "--out", folder]) != 0:
        raise RuntimeError("ffwave failed")
    with open(os.path.join(folder, "program.json"), encoding="utf-8") as handle:
        program = json.load(handle)
    with open(os.path.join(folder, "truth.json"), encoding="utf-8") as handle:
        truth = json.load(handle)
    return block.BlockModel(program, folder), truth


def decode(expected):
    cells, completions = [], []
    for values, _ in expected.records:
        if values[0] & 0xF == 1:
            cfo = values[4] - (1 << 32) if values[4] >> 31 else values[4]
            cells.append({"job": values[0] >> 16, "nid": values[1] & 0x3FF, "timing": values[2],
                          "cfo": cfo / 4096.0, "count": values[1] >> 24, "issb": (values[1] >> 18) & 7})
        else:
            completions.append({"job": values[0] >> 16, "status": (values[0] >> 4) & 0xF,
                                "created": values[1] & 0xFFFF, "reported": values[1] >> 16,
                                "failed": values[2] & 0xFFFF, "duplicate": values[2] >> 16,
                                "dropped": values[3] & 0xFFFF, "aborted": values[3] >> 16,
                                "retired": values[4] & 0xFFFF, "skipped": values[4] >> 16})
    return cells, completions


class SearchJobTest(unittest.TestCase):
    def check_truth(self, cells, truth, tolerance=2):
        """Each record names an SSB of the stream by N_ID and timing, with its CFO and i_SSB."""
        for cell in cells:
            match = [s for s in truth["ssbs"]
                     if s["nid"] == cell["nid"] and abs(s["pss_start"] - cell["timing"]) <= tolerance]
            self.assertEqual(len(match), 1, cell)
            self.assertEqual(cell["issb"], match[0]["ibar"], cell)
            source = [c for c in truth["cells"] if c["nid"] == cell["nid"]][0]
            self.assertLess(abs(cell["cfo"] - source["cfo_sc"]), 0.02, cell)

    def check_counts(self, completion):
        self.assertEqual(completion["created"], completion["reported"] + completion["failed"]
                         + completion["duplicate"] + completion["dropped"] + completion["aborted"])
        self.assertEqual(completion["skipped"], 0)

    def test_initial_each_cell_once(self):
        model, truth = run_case("initial", [{"type": "initial", "job_id": 5, "num_periods": 3, "retry": 1}])
        cells, completions = decode(model.run())
        self.assertEqual(sorted(c["nid"] for c in cells), [211, 874])
        self.check_truth(cells, truth)
        self.assertEqual(completions[0]["status"], 0)
        self.assertEqual(completions[0]["reported"], 2)
        self.assertEqual(completions[0]["retired"], 0)
        self.check_counts(completions[0])

    def test_neighbour_window(self):
        # only cell 874 has its PSS 5,214 samples after a period start
        model, _ = run_case("neighbour", [{"type": "neighbour", "job_id": 6, "num_periods": 2,
                                           "window_offset": 5000, "window_length": 2000}])
        cells, completions = decode(model.run())
        self.assertEqual([c["nid"] for c in cells], [874])
        self.check_counts(completions[0])

    def test_raster_points(self):
        jobs = [{"type": "initial", "job_id": 7, "raster_count": 3, "raster_step_hz": 300_000, "raster_point": 1,
                 "num_periods": 1}]
        model, truth = run_case("raster", jobs, wave={"samples": 130000})
        cells, completions = decode(model.run())
        self.assertEqual(sorted(c["nid"] for c in cells), [211, 874])
        self.check_truth(cells, truth)
        self.assertEqual(completions[0]["reported"], 2)
        self.check_counts(completions[0])

    def test_duplicates_across_points(self):
        # a step of 0.2 subcarrier finds both cells again at the second point
        jobs = [{"type": "initial", "job_id": 8, "raster_count": 2, "raster_step_hz": 3_000, "num_periods": 1}]
        model, _ = run_case("duplicate", jobs, wave={"samples": 100000})
        cells, completions = decode(model.run())
        self.assertEqual(completions[0]["reported"], 2)
        self.assertEqual(completions[0]["duplicate"], 2)
        self.check_counts(completions[0])

    def test_early_end(self):
        jobs = [{"type": "initial", "job_id": 9, "raster_count": 2, "raster_step_hz": 3_000, "num_periods": 2,
                 "cells_wanted": 1}]
        model, _ = run_case("early", jobs, wave={"samples": 100000})
        cells, completions = decode(model.run())
        self.assertGreaterEqual(completions[0]["reported"], 1)
        self.assertEqual(completions[0]["duplicate"], 0)
        self.assertEqual(completions[0]["status"], 0)
        self.check_counts(completions[0])

    def test_retries_and_retired(self):
        # every candidate fails the identity step: a retry per period until the budget is spent
        jobs = [{"type": "initial", "job_id": 10, "num_periods": 3, "retry": 1},
                {"type": "initial", "job_id": 11, "num_periods": 1, "retry": 1}]
        model, _ = run_case("retries", jobs, registers={"THR_SSS": 0xFFFF}, wave={"samples": 160000})
        cells, completions = decode(model.run())
        self.assertEqual(cells, [])
        first, second = completions
        self.assertEqual((first["created"], first["failed"], first["retired"]), (4, 4, 2))
        # a retry still pending when the point ends counts as retired
        self.assertEqual((second["created"], second["failed"], second["retired"]), (2, 2, 2))

    def test_second_cell_by_exclusion(self):
        # two N_ID2 1 cells 3 dB apart, 20 samples apart: one entry, then the retry without the first N_ID1
        wave = {"channel": "none", "snr_db": 15,
                "cells": [{"nid": 211, "ssb_indices": [0], "cfo_sc": 0.1},
                          {"nid": 301, "ssb_indices": [0], "power_db": -3, "cfo_sc": 0.1, "delay": 20}]}
        model, truth = run_case("exclusion", [{"type": "initial", "job_id": 12, "num_periods": 3, "retry": 1}], wave=wave,
                            registers={"SEARCH_DOMINANCE": 8})
        cells, completions = decode(model.run())
        self.assertEqual(sorted(c["nid"] for c in cells), [211, 301])
        # fine sync of the retry locks onto the stronger PSS, 20 samples ahead of the weaker cell's, and
        # the SSS detector moves the timing to the weaker cell's own first path
        self.check_truth(cells, truth, tolerance=2)
        for cell in cells:
            first_path = [s["pss_start"] for s in truth["ssbs"] if s["nid"] == cell["nid"]]
            self.assertTrue(any(p - 18 + ADVANCE <= cell["timing"] <= p + ADVANCE for p in first_path), cell)
        self.check_counts(completions[0])

class PieceTest(unittest.TestCase):
    def test_cell_timing_of_own_sss(self):
        # the reported cell 3 dB below a stronger cell of the same N_ID2, its path delay d later
        n = np.arange(sss.PSS_LEN)
        rng = np.random.default_rng(3)
        for delay in (-40, -6, 0, 6, 20, 60):
            re_re = np.zeros((2 * sss.WORDS, 8), dtype=np.int64)
            re_im = np.zeros((2 * sss.WORDS, 8), dtype=np.int64)
            ys = []
            for a in range(2):
                strong = sss.sss_sequence(231) * np.exp(2j * np.pi * rng.uniform())
                weak = sss.sss_sequence(42) * np.exp(2j * np.pi * (rng.uniform() - n * delay / 256.0))
                y = 3000.0 * strong + 2120.0 * weak + rng.normal(0, 100, n.size) + 1j * rng.normal(0, 100, n.size)
                ys.append(y)
                words = np.zeros(128, dtype=complex)
                words[:n.size] = np.round(y)
                re_re[sss.WORDS * a + sss.SSS_WORD:sss.WORDS * a + sss.SSS_WORD + 16] = words.real.reshape(16, 8)
                re_im[sss.WORDS * a + sss.SSS_WORD:sss.WORDS * a + sss.SSS_WORD + 16] = words.imag.reshape(16, 8)
            fixed = sss.sss_timing(re_re, re_im, 42, 0x80, 2)
            exact = sss.sss_timing_float(np.array(ys), 42, 0x80)
            self.assertTrue(delay - 2 <= fixed["lag"] <= delay, (delay, fixed["lag"]))
            self.assertTrue(delay - 2 <= exact["lag"] <= delay, (delay, exact["lag"]))
            self.assertEqual(fixed["power"].size, 132)
            self.assertEqual(fixed["span"].size, 129)

    def test_dominance_ratio(self):
        self.assertEqual(search.dominance_ratio(0), 65536)
        self.assertEqual(search.dominance_ratio(3), 32846)
        self.assertEqual(search.dominance_ratio(52), 0)

    def test_timing_bounds_must_agree(self):
        early, late = search.Result(), search.Result()
        late.counts["created"] = 1
        self.assertIn("counts", early.compare(late))
        late.counts["created"] = 0
        self.assertEqual(early.compare(late), "")
        for result, slot in ((early, 2), (late, 3)):
            result.reports.append({"nid": 1, "timing": 5, "cfo": 0, "issb": 0, "tag": 17, "slot": slot})
        early.merge_slots([late])
        self.assertIsNone(early.reports[0]["slot"])

    def test_manager_offer_and_take(self):
        manager = cand.CandModel(0x0C00, 0x1000, 10, 15, 19200, 1, 0)
        self.assertIsNone(manager.offer())
        with self.assertRaises(AssertionError):
            manager.take_one()


if __name__ == "__main__":
    unittest.main()
