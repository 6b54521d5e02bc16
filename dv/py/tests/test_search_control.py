import json
import os
import unittest

from ffmodel import block, search
from ffwave.__main__ import main as ffwave_main
from test_search import WORK, decode

NEIGHBOUR_WAVE = {"scs_khz": 240, "decimation": 0, "antennas": 2, "frame_start": 0, "period_ms": 5,
                  "f0_hz": 39_000_120_000, "ssb_offset_hz": 0.0, "channel": "none", "snr_db": 15.0,
                  "level": 0.1, "samples": 74816,
                  "cells": [{"nid": 555, "ssb_indices": [0], "cfo_sc": 0.5, "delay": 5806},
                            {"nid": 97, "ssb_indices": [0], "cfo_sc": -0.5, "delay": 64806}]}
NEIGHBOUR_JOBS = [{"type": "neighbour", "job_id": 301, "num_periods": 1, "start": 2048,
                   "window_offset": 5000, "window_length": 2000},
                  {"type": "neighbour", "job_id": 302, "num_periods": 1, "start": 62048,
                   "window_offset": 4000, "window_length": 2000}]

RETRY_WAVE = {"scs_khz": 15, "decimation": 0, "antennas": 2, "samples": 84000, "frame_start": 3000,
              "period_ms": 5, "f0_hz": 2_100_000_000, "snr_db": 10, "level": 0.25, "channel": "three_path",
              "cells": [{"nid": 211, "ssb_indices": [0], "cfo_sc": 0.3},
                        {"nid": 874, "ssb_indices": [1], "power_db": -3, "cfo_sc": -0.6}]}


def generate(name, wave, jobs, registers, seed=11):
    """ffwave output of a case: the program and the truth."""
    folder = os.path.abspath(os.path.join(WORK, "search_control", name))
    os.makedirs(folder, exist_ok=True)
    case = {"name": name, "seed": seed, "build": "default", "wave": wave, "registers": registers, "jobs": jobs}
    path = os.path.join(folder, "case.json")
    with open(path, "w", encoding="utf-8") as handle:
        json.dump(case, handle)
    if ffwave_main([path, "--out", folder]) != 0:
        raise RuntimeError("ffwave failed")
    with open(os.path.join(folder, "program.json"), encoding="utf-8") as handle:
        program = json.load(handle)
    with open(os.path.join(folder, "truth.json"), encoding="utf-8") as handle:
        truth = json.load(handle)
    return folder, program, truth


def expect(folder, program, **extra):
    return block.BlockModel(dict(program, **extra), folder).run()


def completion_counts(completion):
    return (completion["created"], completion["reported"], completion["failed"], completion["duplicate"],
            completion["dropped"], completion["aborted"])


class AbortTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.folder, cls.program, cls.truth = generate("abort", NEIGHBOUR_WAVE, NEIGHBOUR_JOBS,
                                                      {"SEARCH_DOMINANCE": 5})
        cls.pss = [s["pss_start"] for s in cls.truth["ssbs"]]
        cls.plain = expect(cls.folder, cls.program)

    def aborted(self, at):
        return expect(self.folder, self.program, actions=[{"action": "abort", "at": at}])

    def check_identity(self, completions):
        for completion in completions:
            self.assertEqual(completion["created"], completion["reported"] + completion["failed"]
                             + completion["duplicate"] + completion["dropped"] + completion["aborted"])

    def test_plain_run_reports_both_cells(self):
        cells, completions = decode(self.plain)
        self.assertEqual([c["nid"] for c in cells], [555, 97])
        self.assertEqual([c["status"] for c in completions], [0, 0])

    def test_candidate_in_flight(self):
        # 1,300 samples after the PSS the candidate is past its window and short of its record
        expected = self.aborted(self.pss[0] + 1300)
        cells, completions = decode(expected)
        self.assertEqual([c["nid"] for c in cells], [97])
        first, second = completions
        self.assertEqual(first["status"], 1)
        self.assertEqual(completion_counts(first), (1, 0, 0, 0, 0, 1))
        self.assertEqual(first["retired"], 0)
        self.assertEqual(second["status"], 0)
        self.check_identity(completions)
        # the next job starts far enough ahead that its records do not move, and only
        # RESULT_INDEX follows the missing record
        after = [list(v) for v, _ in expected.records][1:]
        plain = [list(v) for v, _ in self.plain.records][2:]
        for words in after + plain:
            words[9] = 0
        self.assertEqual(after, plain)

    def test_before_the_dispatch(self):
        cells, completions = decode(self.aborted(self.pss[0] - 2000))
        self.assertEqual([c["nid"] for c in cells], [97])
        self.assertEqual(completions[0]["status"], 1)
        self.assertEqual(completion_counts(completions[0]), (0, 0, 0, 0, 0, 0))

    def test_next_job_when_the_first_has_completed(self):
        # the second job runs from about 16,000 samples to past its window at 66,048
        cells, completions = decode(self.aborted(40000))
        self.assertEqual([c["nid"] for c in cells], [555])
        self.assertEqual([c["status"] for c in completions], [0, 1])
        self.assertEqual(completion_counts(completions[1]), (0, 0, 0, 0, 0, 0))

    def test_after_the_last_job_is_discarded(self):
        expected = self.aborted(74000)
        self.assertEqual([v for v, _ in expected.records], [v for v, _ in self.plain.records])

    def test_timing_dependent_abort_is_refused(self):
        # the dispatch of the first cell falls within the bracket of the abort under some timing
        for at in (self.pss[0] + 1000, self.pss[0] + 2200):
            with self.assertRaises(block.ModelError):
                self.aborted(at)

    def test_enable_clear_keeps_the_records(self):
        expected = expect(self.folder, self.program, actions=[{"action": "enable_clear", "at": self.pss[0] + 1300}])
        self.assertEqual([v for v, _ in expected.records], [v for v, _ in self.plain.records])
        self.assertTrue(any("ENABLE cleared" in note for note in expected.notes))

    def test_enable_clear_between_jobs_is_refused(self):
        with self.assertRaises(block.ModelError):
            expect(self.folder, self.program, actions=[{"action": "enable_clear", "at": 12000}])

    def test_unknown_action(self):
        with self.assertRaises(block.ModelError):
            expect(self.folder, self.program, actions=[{"action": "reset", "at": 100}])


class AbortRetryTest(unittest.TestCase):
    def test_pending_retries_count_as_retired(self):
        # both cells fail the identity step in period 0; the abort falls before their retries are due
        jobs = [{"type": "initial", "job_id": 40, "num_periods": 3, "retry": 1}]
        folder, program, truth = generate("abort_retry", RETRY_WAVE, jobs,
                                          {"SEARCH_DOMINANCE": 6, "THR_SSS": 0xFFFF}, seed=7)
        plain = decode(expect(folder, program))[1][0]
        self.assertEqual((plain["created"], plain["failed"], plain["retired"]), (4, 4, 2))
        # START is 0, so the first period of the job is the second burst of the stream
        first_period = sorted(s["pss_start"] for s in truth["ssbs"] if s["pss_start"] >= 19200)[:2]
        cells, completions = decode(expect(folder, program,
                                           actions=[{"action": "abort", "at": first_period[1] + 9000}]))
        self.assertEqual(cells, [])
        completion = completions[0]
        self.assertEqual(completion["status"], 1)
        self.assertEqual(completion_counts(completion), (2, 0, 2, 0, 0, 0))
        self.assertEqual(completion["retired"], 2)


class DroppedBeatTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        jobs = [{"type": "neighbour", "job_id": 501, "num_periods": 1, "start": 2048,
                 "window_offset": 5000, "window_length": 2000}]
        wave = dict(NEIGHBOUR_WAVE, samples=20000, cells=NEIGHBOUR_WAVE["cells"][:1])
        cls.folder, cls.program, cls.truth = generate("drop", wave, jobs, {"SEARCH_DOMINANCE": 5})
        cls.pss = cls.truth["ssbs"][0]["pss_start"]

    def run_with(self, beats):
        expected = expect(self.folder, self.program, dropped_beats=beats)
        registers = {name: value for name, value, _ in expected.registers}
        return decode(expected), registers, expected

    def test_no_drop(self):
        (cells, completions), registers, _ = self.run_with([])
        self.assertEqual([c["nid"] for c in cells], [555])
        self.assertEqual(registers["CNT_BEAT_DROP"], 0)

    def test_drop_in_the_window_drops_the_candidate(self):
        # beats in SSB symbol 3: the PSS frame is whole, the window's last block is bad, and
        # the transient of the search stage after the gap adds peaks whose windows are bad too
        beats = [(self.pss + 900) // 2 + i for i in range(6)]
        (cells, completions), registers, _ = self.run_with(beats)
        self.assertEqual(cells, [])
        completion = completions[0]
        self.assertGreaterEqual(completion["dropped"], 1)
        self.assertEqual(completion["created"], completion["dropped"])
        self.assertEqual(registers["CNT_OVERRUN"], completion["dropped"])
        self.assertEqual(registers["CNT_BEAT_DROP"], 6)

    def test_collector_rule(self):
        # one beat dropped 4 samples into block 31: blocks 31 and 32 are not processed, and
        # block 33 is processed from whole blocks as without the drop
        model = block.BlockModel(dict(self.program, dropped_beats=[7940 // 2]), self.folder)
        plain = block.BlockModel(self.program, self.folder)
        job = block.jobs.decode(self.program["jobs"][0]["words"], 0, model.build)
        searches = [search.SearchJob(m, job, m.settings(job), 1) for m in (model, plain)]
        points = [s.point(0) for s in searches]
        run_start = 2048 + 5000 - searches[0].lead
        for number in (30, 34, 40):
            dropped = searches[0].block_regions(points[0], number, run_start)
            whole = searches[1].block_regions(points[1], number, run_start)
            for (exp_a, power_a, hyp_a), (exp_b, power_b, hyp_b) in zip(dropped, whole):
                self.assertEqual(exp_a, exp_b)
                self.assertEqual(list(power_a), list(power_b))
        for number in (31, 32):
            self.assertIsNone(searches[0].block_regions(points[0], number, run_start))
        self.assertIsNotNone(searches[0].block_regions(points[0], 33, run_start))

    def test_drop_after_the_window(self):
        # the frame after the window loses two blocks, which the peak does not need
        beats = [(self.pss + 1700) // 2]
        (cells, _), _, expected = self.run_with(beats)
        self.assertEqual([c["nid"] for c in cells], [555])

    def test_stream_flags(self):
        stream = block.Stream(os.path.join(self.folder, "beats.hex"), 2, [10, 12])
        self.assertTrue(stream.drops_between(20, 21))
        self.assertFalse(stream.drops_between(26, 100))
        self.assertIsNone(stream.received(26, 100))
        flags = stream.received(16, 32)
        self.assertEqual(list(flags), [True, True, False, True, False, True, True, True])


class NeighbourIntervalTest(unittest.TestCase):
    """Two periods of a neighbour job whose search intervals almost meet (15 kHz, P = 19,200)."""

    def intervals(self, length):
        jobs = [{"type": "neighbour", "job_id": 60, "num_periods": 2, "retry": 1,
                 "window_offset": 0, "window_length": length}]
        wave = dict(RETRY_WAVE, samples=84000)
        folder, program, truth = generate(f"interval_{length}", wave, jobs, {"SEARCH_DOMINANCE": 6}, seed=7)
        return expect(folder, program), truth

    def check(self, length, runs_on):
        expected, truth = self.intervals(length)
        cells, completions = decode(expected)
        self.assertEqual(sorted(c["nid"] for c in cells), [211, 874])
        for cell in cells:
            starts = [s["pss_start"] for s in truth["ssbs"] if s["nid"] == cell["nid"]]
            self.assertTrue(any(abs(s - cell["timing"]) <= 2 for s in starts), cell)
        self.assertEqual(completions[0]["status"], 0)
        self.assertEqual(any("runs on into" in note for note in expected.notes), runs_on)

    def test_ingress_runs_on(self):
        # the second interval starts 500 samples after the first stops, inside the ingress tail
        self.check(19200 - 800 - 768 - 500, True)

    def test_ingress_restarts(self):
        # 1,500 samples: past the tail of 1,024, so the second interval starts its own warm-up
        self.check(19200 - 800 - 768 - 1500, False)

    def test_gap_rule(self):
        job = type("Job", (), {})()
        job.num_periods, job.job_type, job.window_offset, job.window_length = 2, 2, 0, 17132
        searcher = search.SearchJob.__new__(search.SearchJob)
        searcher.job, searcher.period, searcher.scale = job, 19200, 1
        searcher.lead, searcher.tail = 800, 768
        runs = searcher.intervals(10000)
        self.assertEqual(len(runs), 2)
        self.assertEqual(runs[1][0] - runs[0][1], 500)


if __name__ == "__main__":
    unittest.main()


class BusErrorTest(unittest.TestCase):
    """Failed writes and reads in the two neighbour jobs of the abort case."""

    @classmethod
    def setUpClass(cls):
        cls.folder, cls.program, cls.truth = generate("bus_error", NEIGHBOUR_WAVE, NEIGHBOUR_JOBS,
                                                      {"SEARCH_DOMINANCE": 5})

    def failed(self, *errors):
        return expect(self.folder, self.program, bus_errors=[dict(e) for e in errors])

    def registers(self, expected):
        return {name: (value, mask) for name, value, mask in expected.registers}

    def test_first_record(self):
        for kind in ("record", "soft"):
            expected = self.failed({"kind": kind, "index": 0})
            cells, completions = decode(expected)
            self.assertEqual([c["nid"] for c in cells], [97], kind)
            self.assertEqual([c["status"] for c in completions], [4, 0], kind)
            self.assertEqual(completion_counts(completions[0]), (1, 0, 0, 0, 0, 1), kind)
            registers = self.registers(expected)
            self.assertEqual(registers["CNT_BUS_ERROR"][0], 1)
            self.assertEqual(registers["RES_PI"][0], 3)
            self.assertEqual(registers["JOB_CI"][0], 2)

    def test_record_of_the_second_job(self):
        cells, completions = decode(self.failed({"kind": "record", "index": 2}))
        self.assertEqual([c["nid"] for c in cells], [555])
        self.assertEqual([c["status"] for c in completions], [0, 4])
        self.assertEqual(completion_counts(completions[1]), (1, 0, 0, 0, 0, 1))

    def test_completion_stops_the_engine(self):
        expected = self.failed({"kind": "record", "index": 1})
        cells, completions = decode(expected)
        self.assertEqual([c["nid"] for c in cells], [555])
        self.assertEqual(completions, [])
        registers = self.registers(expected)
        self.assertEqual(registers["STATUS"], (0x14, 0xFFFF_FFFF))
        self.assertEqual(registers["RES_PI"][0], 1)
        self.assertEqual(registers["JOB_CI"][0], 0)
        self.assertEqual(registers["CNT_BUS_ERROR"][0], 1)

    def test_soft_error_passes_a_completion(self):
        # the completion of the first job takes entry 1 and writes no soft bits
        cells, completions = decode(self.failed({"kind": "soft", "index": 1}))
        self.assertEqual([c["status"] for c in completions], [0, 0])
        self.assertEqual(len(cells), 2)

    def test_descriptor(self):
        expected = self.failed({"kind": "descriptor", "index": 0})
        cells, completions = decode(expected)
        self.assertEqual(completions[0]["job"], 0)
        self.assertEqual(completions[0]["status"], 4)
        self.assertEqual(completion_counts(completions[0]), (0, 0, 0, 0, 0, 0))
        self.assertEqual([c["nid"] for c in cells], [97])
        self.assertEqual(self.registers(expected)["CNT_BUS_ERROR"][0], 8)
        _, completions = decode(self.failed({"kind": "descriptor", "index": 1, "beats": 0xFE}))
        self.assertEqual(completions[1]["job"], 302)
        self.assertEqual(completions[1]["status"], 4)

    def test_abort_with_a_bus_error_is_refused(self):
        with self.assertRaises(block.ModelError):
            expect(self.folder, self.program, bus_errors=[{"kind": "record", "index": 0}],
                   actions=[{"action": "abort", "at": self.truth["ssbs"][0]["pss_start"] + 300}])

    def test_unknown_kind(self):
        with self.assertRaises(block.ModelError):
            self.failed({"kind": "completion", "index": 0})
