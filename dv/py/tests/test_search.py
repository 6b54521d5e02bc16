import json
import os
import types
import unittest

import numpy as np

import synth
from ffmodel import block, cand, chain, search, sss
from ffwave.__main__ import main as ffwave_main

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "..", "tests", "cases")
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


def run_case_file(name):
    """A case file of the top-level tests at its own settings."""
    with open(os.path.join(CASES, name + ".json"), encoding="utf-8") as handle:
        case = json.load(handle)
    folder = os.path.abspath(os.path.join(WORK, "search", name))
    os.makedirs(folder, exist_ok=True)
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


def within_tolerance(timing, first_path, advance=ADVANCE):
    return first_path - 18 + advance <= timing <= first_path + advance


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

    def test_deferred_duplicate_averages_nothing(self):
        # a cell and its echo 3 dB weaker, the echo a duplicate, then the cell alone: two SSBs in its average
        model, _ = run_case_file("search_duplicate_meas_240k")
        expected = model.run()
        cells, completions = decode(expected)
        self.assertEqual([(c["job"], c["nid"], c["count"]) for c in cells], [(2491, 417, 1), (2492, 417, 2)])
        self.assertEqual((completions[0]["reported"], completions[0]["duplicate"]), (1, 1))
        for values, masks in expected.records:
            if values[0] & 0xF == 1:
                self.assertEqual((masks[1] >> 24, masks[5], masks[6] & 0xFFFF), (0xFF, 0xFFFF_FFFF, 0xFFFF))
        for completion in completions:
            self.check_counts(completion)

    def check_own_first_path(self, cells, truth):
        for cell in cells:
            paths = [s["pss_start"] for s in truth["ssbs"] if s["nid"] == cell["nid"]]
            self.assertTrue(any(within_tolerance(cell["timing"], p) for p in paths), (cell, paths))

    def test_shared_entry_weak_first(self):
        # the weaker cell's SSS wins the first candidate, whose fine timing lies on the other cell's paths
        model, truth = run_case_file("search_same_nid2_weak_first_30k")
        expected = model.run()
        cells, completions = decode(expected)
        self.assertEqual([c["nid"] for c in cells], [42])
        self.check_own_first_path(cells, truth)
        first = [out for _, _, out in expected.candidates if out["end"] == chain.END_REPORTED][0]
        self.assertEqual(first["sss"]["second_valid"], 1)
        self.assertEqual(first["measured"], 1)
        self.check_counts(completions[0])

    def test_shared_entry_half_range(self):
        # the coarse timing lies at the weaker cell, and fine sync stops at the low end of its range
        model, truth = run_case_file("search_same_nid2_half_range_30k")
        expected = model.run()
        cells, completions = decode(expected)
        self.assertEqual([c["nid"] for c in cells], [231])
        self.check_own_first_path(cells, truth)
        first = [out for _, _, out in expected.candidates if out["end"] == chain.END_REPORTED][0]
        self.assertEqual(first["measured"], 1)
        self.check_counts(completions[0])

    def test_shared_entry_early_weak(self):
        # the weaker cell 16 samples ahead holds fine sync inside its range with its m_2 below THR_SSS
        model, truth = run_case_file("search_same_nid2_early_weak_30k")
        expected = model.run()
        cells, completions = decode(expected)
        self.assertEqual([c["nid"] for c in cells], [231])
        self.check_own_first_path(cells, truth)
        candidate, first = [(c, out) for _, c, out in expected.candidates if out["end"] == chain.END_REPORTED][0]
        self.assertEqual(first["sss"]["second_valid"], 0)
        self.assertEqual(first["measured"], 1)
        fine = first["sync"]["fine_timing"] - first["cell_timing"]["lag"]
        self.assertLess(abs(sss.fine_lag(fine, candidate.coarse_timing)), 16)
        paths = {s["nid"]: s["pss_start"] for s in truth["ssbs"]}
        self.assertEqual(paths[231] - paths[42], 16)
        self.assertEqual(fine, paths[42])
        self.assertFalse(within_tolerance(fine, paths[231]))
        self.check_counts(completions[0])


def two_cells(first_gain, second_gain, second_delay, seed, snr_db=25.0):
    """N_ID 231 at 1,024 and N_ID 42 of the same N_ID2 second_delay samples later, two antennas."""
    rng = np.random.default_rng(seed)
    x = 0
    for nid, gain, start in ((231, first_gain, 1024), (42, second_gain, 1024 + second_delay)):
        gains = gain * np.exp(2j * np.pi * rng.uniform(size=2))
        x = x + synth.stream(nid, 0, rng.integers(0, 2, 864), 2, gains, cfo_sc=0.05, pss_start=start)
    noise = 200.0**2 * 10 ** (-snr_db / 10)
    return x + np.sqrt(noise / 2) * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))


class MeasuredTest(unittest.TestCase):
    def test_rule(self):
        # every passing search candidate is measured, whatever its retry, m_2 and fine lag
        for exclude in (-1, 0, 5, 335):
            for second_valid in (0, 1):
                for lag, half_range in ((3, 16), (-16, 16), (16, 16), (15, 16), (-15, 16), (0, 0), (63, 63),
                                        (-64, 63)):
                    arguments = (exclude, -1, second_valid, lag, half_range)
                    self.assertEqual(sss.sss_measured(*arguments), 1, arguments)
                    for known in (0, 42, 1007):
                        arguments = (exclude, known, second_valid, lag, half_range)
                        self.assertEqual(sss.sss_measured(*arguments), 0, arguments)

    def test_fine_lag_wraps(self):
        self.assertEqual(sss.fine_lag(0x0000_0008, 0xFFFF_FFF8), 16)
        self.assertEqual(sss.fine_lag(0xFFFF_FFF5, 0x0000_0005), -16)
        self.assertEqual(sss.fine_lag(1000, 1000), 0)

    def run_both(self, x, cand_fields, **fields):
        settings = chain.Settings(antennas=2, **fields)
        candidate = chain.Candidate(**cand_fields)
        x_re, x_im, exps = synth.quantize(x, 2)
        return chain.process(x_re, x_im, exps, 0, candidate, settings), chain.process_float(x, 0, candidate, settings)

    def test_later_cell_reported_from_own_sss(self):
        # the later cell is 1.6 dB stronger: fine sync takes the earlier cell's path 15 samples ahead,
        # and the SSS detector reports the later cell with the earlier one's N_ID1 passing second
        for out in self.run_both(two_cells(200.0, 240.0, 15, seed=1), {"coarse_timing": 1039, "nid2": 0}):
            self.assertEqual(out["end"], chain.END_REPORTED)
            self.assertEqual(out["sss"]["nid"], 42)
            self.assertEqual(out["measured"], 1)
            self.assertEqual(out["sync"]["fine_timing"] - out["cell_timing"]["lag"], 1024)
            self.assertTrue(within_tolerance(out["sync"]["fine_timing"], 1039), out["sync"]["fine_timing"])
            # only the retry is an own-SSS candidate of the DMRS detector
            self.assertNotIn("measured_metrics", out["dmrs"])
        fixed, _ = self.run_both(two_cells(200.0, 240.0, 15, seed=1), {"coarse_timing": 1039, "nid2": 0})
        self.assertEqual(fixed["sss"]["second_valid"], 1)

    def test_earlier_cell_outside_range(self):
        # the earlier, stronger cell lies 21 samples ahead of the coarse timing, outside the half range
        for out in self.run_both(two_cells(200.0, 140.0, 21, seed=2), {"coarse_timing": 1045, "nid2": 0}):
            self.assertEqual(out["sss"]["nid"], 231)
            self.assertEqual(out["measured"], 1)
            self.assertTrue(within_tolerance(out["sync"]["fine_timing"], 1024), out["sync"]["fine_timing"])

    def test_lone_cell_at_range_end(self):
        rng = np.random.default_rng(3)
        x = synth.stream(231, 0, rng.integers(0, 2, 864), 2, 200.0 * np.ones(2), cfo_sc=0.05)
        # 22 samples late, so the span rule stops at -H with the path 6 samples before it
        for out in self.run_both(x, {"coarse_timing": 1046, "nid2": 0}, pss_quality_min=0):
            self.assertEqual(out["end"], chain.END_REPORTED)
            self.assertEqual(out["sync"]["fine_timing"] - out["cell_timing"]["lag"], 1030)
            self.assertEqual(out["measured"], 1)
            self.assertTrue(within_tolerance(out["sync"]["fine_timing"], 1024), out["sync"]["fine_timing"])
        fixed, _ = self.run_both(x, {"coarse_timing": 1046, "nid2": 0}, pss_quality_min=0)
        self.assertEqual(fixed["sss"]["second_valid"], 0)
        # inside the range the lone cell is measured too, and its cell timing is its path
        for out in self.run_both(x, {"coarse_timing": 1028, "nid2": 0}):
            self.assertEqual(out["measured"], 1)
            self.assertEqual(out["sync"]["fine_timing"] - out["cell_timing"]["lag"], 1024)
            self.assertEqual(out["sync"]["fine_timing"], 1024)
        # with a half range of 0 every passing search candidate is measured
        for out in self.run_both(x, {"coarse_timing": 1024, "nid2": 0}, half_range=0):
            self.assertEqual(out["measured"], 1)
            self.assertTrue(within_tolerance(out["sync"]["fine_timing"], 1024), out["sync"]["fine_timing"])

    def test_tracking_keeps_fine_timing(self):
        x = two_cells(200.0, 240.0, 15, seed=1)
        for out in self.run_both(x, {"coarse_timing": 1039, "nid2": 0, "nid_known": True, "nid": 42}):
            self.assertEqual(out["measured"], 0)
            self.assertEqual(out["sync"]["fine_timing"], 1024)

    def test_retry_is_own_sss(self):
        x = two_cells(240.0, 170.0, 20, seed=4)
        for out in self.run_both(x, {"coarse_timing": 1024, "nid2": 0, "exclude_nid1": 77}):
            self.assertEqual(out["sss"]["nid"], 42)
            self.assertEqual(out["measured"], 1)
            self.assertIn("measured_metrics", out["dmrs"])
            self.assertTrue(within_tolerance(out["sync"]["fine_timing"], 1044), out["sync"]["fine_timing"])


def duplicate_simulation():
    """A search simulation of one job on its own, for the duplicate rule."""
    job = types.SimpleNamespace(retry=1, cells_wanted=32, job_id=1)
    owner = types.SimpleNamespace(job=job, cfar=0x0C00, dispatch=0x1000, dominance=10, merge=15,
                                  period_ssb=19200, delay=0, stages=0, ratio=0, samples=lambda count: count)
    simulation = search.Simulation(owner, search.FAST, 0, 0)
    simulation.grid_origin = 0
    simulation.manager = types.SimpleNamespace(outcome=lambda *args, **fields: None)
    return simulation


def duplicate_candidate(timing, tag, nid):
    """A reported candidate of N_ID nid at a fine timing, in slot tag mod 8 of point 0."""
    out = {"end": chain.END_REPORTED, "sync": {"fine_timing": timing, "cfo": 0},
           "sss": {"nid": nid, "sss_metric": 4096, "second_metric": 0, "second_valid": 0, "second_nid1": 0},
           "dmrs": {"issb": 0, "residual_cfo": 0}}
    return chain.Candidate(coarse_timing=timing, nid2=nid % 3,
                           extra={"out": out, "coarse": timing, "slot": tag % 8, "tag": tag,
                                  "point": types.SimpleNamespace(number=0)})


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

    def test_duplicate_table_holds_every_report(self):
        # CELLS_WANTED 32 and seven more in flight at the early end: the first of 39 cells still counts
        simulation = duplicate_simulation()

        def candidate(nid, timing, tag):
            return duplicate_candidate(timing, tag, nid)

        for number in range(39):
            reported = candidate(3 * number, 1000 + 400 * number, number)
            simulation.sss_exit(0, reported)
            simulation.end(0, reported, cand.END_REPORTED)
        self.assertEqual(len(simulation.table), 39)
        simulation.events.clear()
        again = candidate(0, 1100, 40)
        simulation.sss_exit(0, again)
        self.assertEqual([event[2:] for event in simulation.events], [("end", (again, cand.END_DUPLICATE))])
        extra = candidate(3 * 40, 17000, 41)
        simulation.sss_exit(0, extra)
        with self.assertRaises(search.SearchError):
            simulation.end(0, extra, cand.END_REPORTED)

    def test_duplicate_waits_for_earlier_end(self):
        simulation = duplicate_simulation()

        def candidate(timing, tag):
            return duplicate_candidate(timing, tag, 603)

        def duplicates():
            found = [event[3][0] for event in simulation.events
                     if event[2] == "end" and event[3][1] == cand.END_DUPLICATE]
            simulation.events.clear()
            return found

        # the earlier candidate fails: the later one goes on and is reported
        failed, later = candidate(5000, 0), candidate(5004, 1)
        simulation.sss_exit(0, failed)
        simulation.sss_exit(10, later)
        self.assertEqual(duplicates(), [])
        simulation.end(20, failed, cand.END_DMRS)
        self.assertEqual(duplicates(), [])
        simulation.end(30, later, cand.END_REPORTED)
        self.assertEqual(simulation.result.counts["reported"], 1)

        # the earlier candidate is reported: the later one ends as a duplicate after it
        first, second = candidate(9000, 2), candidate(9003, 3)
        simulation.sss_exit(40, first)
        simulation.sss_exit(50, second)
        self.assertEqual(duplicates(), [])
        with self.assertRaises(search.SearchError):
            simulation.end(55, second, cand.END_REPORTED)
        second.extra["ended"] = False
        simulation.result.counts["reported"] = 1
        simulation.end(60, first, cand.END_REPORTED)
        self.assertEqual(duplicates(), [second])

        # a chain of three: the first fails, the second is reported, the third is its duplicate
        chain_head, chain_middle, chain_tail = candidate(13000, 4), candidate(13002, 5), candidate(13005, 6)
        for number, item in enumerate((chain_head, chain_middle, chain_tail)):
            simulation.sss_exit(100 + number, item)
        self.assertEqual(duplicates(), [])
        simulation.end(110, chain_head, cand.END_IDENTITY)
        self.assertEqual(duplicates(), [])
        self.assertEqual(chain_tail.extra["waits"], {id(chain_middle)})
        simulation.end(120, chain_middle, cand.END_REPORTED)
        self.assertEqual(duplicates(), [chain_tail])

        # a reported cell still kills at once
        again = candidate(5010, 7)
        simulation.sss_exit(130, again)
        self.assertEqual(duplicates(), [again])

    def test_deferred_duplicate_is_not_measured(self):
        simulation = duplicate_simulation()

        def candidate(timing, tag):
            return duplicate_candidate(timing, tag, 417)

        def measured():
            return [(event["cand"].extra["tag"], event["state"]) for event in simulation.result.measured]

        # the echo passes its DMRS end while held for the decision, and the reported cell kills it
        cell, echo = candidate(5000, 0), candidate(5100, 1)
        simulation.sss_exit(0, cell)
        simulation.sss_exit(10, echo)
        self.assertEqual(echo.extra["waits"], {id(cell)})
        late = echo.extra["dmrs_end"] + 500
        simulation.end(late, cell, cand.END_REPORTED)
        simulation.end(late + 1, echo, cand.END_DUPLICATE)
        self.assertEqual(simulation.result.counts["duplicate"], 1)
        self.assertEqual(measured(), [(0, "report")])

        # an abort kills a held echo after its DMRS end: still not measured
        cell, echo = candidate(9000, 2), candidate(9100, 3)
        simulation.sss_exit(1000, cell)
        simulation.sss_exit(1010, echo)
        simulation.end(echo.extra["dmrs_end"] + 10, echo, cand.END_ABORTED)
        self.assertEqual(measured(), [(0, "report")])

        # a candidate that waits for nothing may have been measured when the abort comes after its DMRS end
        simulation.end(cell.extra["dmrs_end"] + 10, cell, cand.END_ABORTED)
        self.assertEqual(measured(), [(0, "report"), (2, "maybe")])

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
