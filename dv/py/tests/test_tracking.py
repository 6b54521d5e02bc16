import dataclasses
import unittest

from ffmodel import ingress, jobs, tracking


def tracking_job(cells, stages=2, period_code=1, scs=1, periods=6):
    words = [0] * 32
    words[0] = 3 | 77 << 16
    words[1] = scs | stages << 4 | 1 << 8 | period_code << 10 | periods << 24
    words[6] = len(cells)
    for number, (nid, index, half_frame, cfo) in enumerate(cells):
        words[8 + 3 * number] = nid | index << 16
        words[9 + 3 * number] = half_frame & 0xFFFF_FFFF
        words[10 + 3 * number] = (half_frame >> 32) | (cfo & 0xFFFF) << 16
    job = jobs.decode(words, 0, {"rx2": True, "fr2": True, "track": True})
    assert job.status == jobs.STATUS_DONE
    return job


class TrackingTest(unittest.TestCase):
    def test_period_and_windows(self):
        job = tracking_job([(10, 3, 100000, -40)])
        table = [0] * 64
        table[3] = 1234
        schedule = tracking.Schedule(job, table, 16, 0, 0)
        period = 19200 * 2 ** (1 + 1 + 2)
        self.assertEqual(schedule.period, period)
        self.assertEqual(schedule.period, job.period_input_samples())
        cand = next(schedule.candidates())
        expected = 100000 + 4 * 1234
        coarse = (expected + ingress.group_delay(2)) >> 2
        self.assertEqual((cand.coarse_timing, cand.window_first, cand.window_last),
                         (coarse, coarse - 34, coarse + 1093))
        self.assertEqual((cand.coarse_cfo, cand.nid2, cand.extra["slot"]), (-40, 1, 0))
        self.assertEqual(cand.extra["open_time"], 4 * ((coarse - 34) // 256 * 256) - ingress.warmup_samples(2) - 32)

    def test_first_period_bound(self):
        job = tracking_job([(10, 0, 5000, 0)])
        bound = lambda start: start + (274 + 16) * 4 + ingress.warmup_samples(2) - ingress.group_delay(2) + 96
        # cell 0 is set up within 108 cycles of the job start
        setup = tracking.input_samples(job, 108)
        edge = 5000 - bound(0)
        self.assertEqual(tracking.Schedule(job, [0] * 64, 16, edge - setup, edge - setup).cells[0].expected, 5000)
        later = tracking.Schedule(job, [0] * 64, 16, edge + 1, edge + 1)
        self.assertEqual(later.cells[0].expected, 5000 + job.period_input_samples())
        with self.assertRaises(tracking.ScheduleError):
            tracking.Schedule(job, [0] * 64, 16, edge - setup, edge - setup + 1)

    def test_setup_of_later_cells(self):
        # the same SSB is safe for cell 0 and ambiguous for cell 1, set up 100 cycles later
        bound = lambda start: start + (274 + 16) * 4 + ingress.warmup_samples(2) - ingress.group_delay(2) + 96
        job = tracking_job([(10, 0, 5000, 0)] * 8)
        first = tracking.input_samples(job, 108)
        last = tracking.input_samples(job, 808)
        start = 5000 - bound(0) - first
        self.assertGreater(last, first)
        with self.assertRaisesRegex(tracking.ScheduleError, "cell 1:"):
            tracking.Schedule(job, [0] * 64, 16, start, start)
        start = 5000 - bound(0) - last
        schedule = tracking.Schedule(job, [0] * 64, 16, start, start)
        self.assertEqual({cell.expected for cell in schedule.cells}, {5000})

    def test_old_half_frame(self):
        # a half frame about 10^11 samples old moves forward by whole periods past the bound
        limit = lambda start: start + (274 + 16) * 2 + ingress.warmup_samples(1) - ingress.group_delay(1) + 96
        start = 3 * 10**11
        half_frame = start - 10**11 - 777
        job = tracking_job([(10, 0, half_frame, 0)], stages=1)
        expected = tracking.Schedule(job, [0] * 64, 16, start, start).cells[0].expected
        period = job.period_input_samples()
        self.assertEqual((expected - half_frame) % period, 0)
        self.assertGreaterEqual(expected, limit(start + tracking.input_samples(job, 108)))
        self.assertLess(expected - period, limit(start))

    def test_half_frame_range(self):
        # HALF_FRAME must lie within 2^47 input samples of the timebase
        start = (1 << 47) + (1 << 40)
        job = tracking_job([(10, 0, start - (1 << 47) - 5, 0)])
        with self.assertRaises(tracking.ScheduleError):
            tracking.Schedule(job, [0] * 64, 16, start, start)
        job = tracking_job([(10, 0, start - (1 << 47) + (1 << 20), 0)])
        expected = tracking.Schedule(job, [0] * 64, 16, start, start).cells[0].expected
        self.assertEqual((expected - start + (1 << 47) - (1 << 20)) % job.period_input_samples(), 0)
        self.assertLess(abs(expected - start), job.period_input_samples())
        job = tracking_job([(10, 0, start + (1 << 46), 0)])
        self.assertEqual(tracking.Schedule(job, [0] * 64, 16, start, start).cells[0].expected, start + (1 << 46))

    def test_late_window_skipped(self):
        # the turn comes up to turn_samples after the window completes, and a
        # turn later than the next open time plus 32 samples skips that period
        job = tracking_job([(10, 0, 50000, 0)], periods=4)
        period = job.period_input_samples()

        def first_turn(turn):
            schedule = tracking.Schedule(job, [0] * 64, 16, 0, 0)
            cand = next(schedule.candidates())
            schedule.outcome(dataclasses.replace(cand, window_last=turn >> 2), None)
            return schedule, next(schedule.candidates())

        reference = tracking.Schedule(job, [0] * 64, 16, 0, 0)
        next_open = reference.open_time(reference.window(50000 + period)[1])
        schedule, cand = first_turn(next_open + 32 - reference.turn_samples)
        self.assertEqual((schedule.skipped, cand.extra["expected"]), (0, 50000 + period))
        schedule, cand = first_turn(next_open + 36)
        self.assertEqual((schedule.skipped, cand.extra["expected"]), (1, 50000 + 2 * period))
        with self.assertRaises(tracking.ScheduleError):
            first_turn(next_open - 40)

    def test_ignored_cell_words(self):
        # the words of cells at and above NUM_CELLS are not checked, SSB_INDEX included
        words = [0] * 32
        words[0] = 3 | 5 << 16
        words[1] = 1 << 24
        words[6] = 1
        words[8] = 17
        words[11] = 0xFFFF_FFFF
        words[31] = 0x8000_0001
        build = {"rx2": False, "fr2": False, "track": True}
        self.assertEqual(jobs.decode(words, 0, build).status, jobs.STATUS_DONE)
        words[6] = 2
        self.assertEqual(jobs.decode(words, 0, build).status, jobs.STATUS_MALFORMED)
        words[11] = 9 << 16
        words[31] = 0
        job = jobs.decode(words, 0, build)
        self.assertEqual((job.status, job.reason), (jobs.STATUS_MALFORMED, "SSB_INDEX of cell 1"))
        words[11] = 7 << 16
        self.assertEqual(jobs.decode(words, 0, build).status, jobs.STATUS_DONE)

    def test_drift_and_expectation(self):
        job = tracking_job([(10, 0, 50000, 0)], periods=8)
        schedule = tracking.Schedule(job, [0] * 64, 16, 0, 0)
        delay = ingress.group_delay(2)
        period = job.period_input_samples()
        drift_per_period = 37
        expected = 50000
        drift = 0
        reported_last = False
        outcomes = [True, True, True, False, True, True, True, True]
        for number, cand in enumerate(schedule.candidates()):
            self.assertEqual(cand.extra["expected"], expected)
            self.assertEqual(cand.coarse_timing, (expected + delay) >> 2)
            truth = 50000 + number * (period + drift_per_period)
            if outcomes[number]:
                fine = (truth + delay) >> 2
                schedule.outcome(cand, fine)
                error = (fine << 2) - delay - expected
                if reported_last:
                    drift = max(-63, min(63, drift + (error >> 2)))
                expected = expected + period + drift + error
                reported_last = True
            else:
                schedule.outcome(cand, None)
                expected = expected + period + drift
                reported_last = False
            self.assertEqual(schedule.cells[0].drift, drift)
        self.assertEqual(number, 7)
        self.assertGreater(drift, 20)

    def test_issue_order(self):
        # two cells whose windows end in one ring word go lowest slot first
        job = tracking_job([(1, 1, 40000, 0), (2, 0, 40000, 0)], periods=1)
        table = [0] * 64
        table[0] = 4
        table[1] = 6
        schedule = tracking.Schedule(job, table, 16, 0, 0)
        order = []
        for cand in schedule.candidates():
            order.append(cand.extra["slot"])
            schedule.outcome(cand, None)
        self.assertEqual(order, [0, 1])
        table[1] = 300
        schedule = tracking.Schedule(job, table, 16, 0, 0)
        order = []
        for cand in schedule.candidates():
            order.append(cand.extra["slot"])
            schedule.outcome(cand, None)
        self.assertEqual(order, [1, 0])


if __name__ == "__main__":
    unittest.main()
