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
        edge = 5000 - bound(0)
        self.assertEqual(tracking.Schedule(job, [0] * 64, 16, edge, edge).cells[0].expected, 5000)
        later = tracking.Schedule(job, [0] * 64, 16, edge + 1, edge + 1)
        self.assertEqual(later.cells[0].expected, 5000 + job.period_input_samples())
        with self.assertRaises(tracking.ScheduleError):
            tracking.Schedule(job, [0] * 64, 16, edge, edge + 1)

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
