import unittest

import numpy as np

from ffmodel import cand

NOISE = float(1 << 22)
PERIOD = 19200


def regions(rng, index, cells=(), exp=2):
    """Three regions of exponential noise with cells as (nid2, SSB-rate start, power over noise, hyp)."""
    out = []
    for nid2 in range(3):
        value = rng.exponential(NOISE, 128)
        hyp = np.full(128, 2)
        for cell_nid2, start, power, cell_hyp in cells:
            lag = (start + 27) // 2 - index
            if cell_nid2 == nid2 and 0 <= lag < 128:
                value[lag] += power * NOISE
                hyp[lag] = cell_hyp
        out.append((exp, np.floor(value / 4.0 ** exp).astype(np.int64), hyp))
    return out


def run(model, rng, blocks, cells, float_model=False, slots=8, loss=None):
    """loss maps a block number to the clip loss of the windows of its lags."""
    for block in blocks:
        index = 128 * block
        data = regions(rng, index, cells)
        if float_model:
            data = [(0, power.astype(float) * 4.0 ** exp, hyp) for exp, power, hyp in data]
        model.block(index, data, clip_loss=(loss or {}).get(block, 0))
        model.take(slots)
    model.stop()
    model.take(slots)


class LevelTest(unittest.TestCase):
    def test_examples(self):
        self.assertEqual(cand.level(0, 5), 0)
        self.assertEqual(cand.level(1, 0), 0)
        self.assertEqual(cand.level(3, 0), 384)
        self.assertEqual(cand.level(1 << 31, 1), 256 * 33)

    def test_monotonic(self):
        rng = np.random.default_rng(1)
        values = sorted(int(v) for v in rng.integers(1, 1 << 32, 5000))
        levels = [cand.level(v, 3) for v in values]
        self.assertEqual(levels, sorted(levels))
        for v in values[::50]:
            self.assertLess(abs(cand.level(v, 3) - 256 * (np.log2(v) + 6)), 23)

    def test_metric(self):
        self.assertEqual(cand.metric_of(1000, 1000), 256)
        self.assertEqual(cand.metric_of(1256, 1000), 512)
        self.assertEqual(cand.metric_of(0, 3000), 0)
        self.assertEqual(cand.metric_of(5000, 0), (12 << 16) | (392 << 7))


class FloorTest(unittest.TestCase):
    def test_noise_floor_settles(self):
        # with the clip at twice the floor, exponential noise settles where f = 1 - exp(-2 f)
        settled = 0.8
        for _ in range(50):
            settled = 1 - np.exp(-2 * settled)
        rng = np.random.default_rng(2)
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        run(model, rng, range(100, 260), [])
        for floor in model.floor:
            self.assertTrue(floor.valid)
            value = floor.value * 4.0 ** floor.exp / NOISE
            self.assertLess(abs(value - settled), 0.04)
            self.assertTrue(floor.value >> 30 or floor.exp == 0)
        self.assertEqual(model.dispatched, [])

    def test_new_floor_normalized(self):
        floor = cand.Floor()
        floor.update(5, 3)
        self.assertEqual((floor.value, floor.exp), (5 << 6, 0))
        floor.update(0, 0)
        self.assertTrue(floor.valid)

    def test_floor_under_the_region_kept(self):
        # a floor of 2^30 x 4^12 aligns to 0 in a region of exponent 28 and is kept as it is
        floor = cand.Floor()
        floor.update(1 << 30, 12)
        kept = (floor.value, floor.exp)
        floor.update(0xFFFF_FFFF, 28)
        self.assertTrue(floor.valid)
        self.assertEqual((floor.value, floor.exp), kept)
        # one exponent closer the floor aligns to 1 and takes a sixteenth of the region's mean
        floor.update(1 << 31, 27)
        self.assertEqual((floor.value, floor.exp, floor.valid), (((1 << 27) + 1) << 4, 25, True))


class ListTest(unittest.TestCase):
    def test_cell_dispatched_with_timing_and_cfo(self):
        rng = np.random.default_rng(3)
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        run(model, rng, range(8, 30), [(1, 4001, 40.0, 4)])
        self.assertEqual([(d["nid2"], d["coarse_timing"], d["coarse_cfo"], d["retry"]) for d in model.dispatched],
                         [(1, 4001, 4096, 0)])

    def test_merge_and_confirm(self):
        rng = np.random.default_rng(4)
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        cells = [(0, 3001, 40.0, 2)]
        run(model, rng, range(10, 30), cells)
        tag = model.dispatched[0]["tag"]
        model.outcome(tag, 1, cand.END_REPORTED, nid1=5)
        # the next burst, 10 samples later: the confirmed entry absorbs the peak
        shifted = [(0, 3001 + PERIOD + 10, 40.0, 2)]
        run(model, rng, range(10 + PERIOD // 256, 30 + PERIOD // 256), shifted)
        self.assertEqual(len(model.dispatched), 1)
        nid2, entry = model.find(tag)
        self.assertEqual(entry.state, cand.CONFIRMED)
        self.assertGreater(entry.metric, model.dispatched[0]["metric"])

    def test_busy_entries_are_never_replaced(self):
        rng = np.random.default_rng(5)
        model = cand.CandModel(0x0C00, 0x1000, 60, 15, PERIOD, 1, 0)
        cells = [(0, 2 * (128 * (10 + i // 2) + (40 if i % 2 else 100)) - 27, 200.0 - 10 * i, 2) for i in range(16)]
        run(model, rng, range(8, 22), cells, slots=16)
        self.assertEqual(len(model.dispatched), 16)
        tags = {d["tag"] for d in model.dispatched}
        stronger = [(0, 2 * (128 * 9 + 70) - 27, 400.0, 2)]
        run(model, rng, range(6, 22), stronger, slots=16)
        self.assertEqual(len(model.dispatched), 16)
        self.assertEqual({e.id + 0 for e in model.lists[0]}, set(range(16)))
        self.assertEqual({16 * 0 + e.id for e in model.lists[0] if e.state == cand.BUSY}, tags)

    def test_retry_and_retire(self):
        rng = np.random.default_rng(6)
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        run(model, rng, range(20, 40), [(2, 6001, 40.0, 2)])
        first = model.dispatched[0]
        model.outcome(first["tag"], 1, cand.END_IDENTITY)
        self.assertEqual(model.retired_count, 1)
        run(model, rng, range(20 + PERIOD // 256, 40 + PERIOD // 256), [(2, 6001 + PERIOD, 40.0, 2)])
        retry = model.dispatched[1]
        self.assertEqual((retry["retry"], retry["coarse_timing"]), (1, 6001 + PERIOD))
        self.assertEqual(model.retired_count, 0)
        model.outcome(retry["tag"], 1, cand.END_DMRS)
        self.assertEqual(model.retired_count, 1)
        model.clear()
        self.assertEqual(model.retired_count, 1)
        model.start()
        self.assertEqual(model.retired_count, 0)

    def test_phase_tolerance_wraps(self):
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        model.lists[0][0].state = cand.WAITING
        model.lists[0][0].phase = 3
        model.lists[0][0].metric = 100
        peak = cand.Peak(0, 20, 1 << 20, 0, 2, 0)
        block = {"index": 0, "phase": PERIOD - 50, "bins": None}
        model._update(block, peak, cand.level(1 << 20, 0))
        self.assertGreater(model.lists[0][0].metric, 100)


STRONG = 2 * (128 * 10 + 20) - 27
SYMBOL = 274


class DominanceTest(unittest.TestCase):
    # a strong PSS with its SSS and PBCH symbols 9 to 15 dB under it in two lists, weak cells
    # before and inside its SSB and one 1,500 samples after its PSS
    CELLS = [(0, STRONG, 10000.0, 2), (2, STRONG - 100, 40.0, 2), (1, STRONG + 400, 40.0, 2),
             (1, STRONG + 1500, 40.0, 2)]
    CELLS += [(nid2, STRONG + k * SYMBOL, (1250.0 if k == 2 else 1000.0) / (nid2 + 1), 2)
              for k in (1, 2, 3) for nid2 in (0, 2)]

    def check(self, model, float_model):
        run(model, np.random.default_rng(8), range(4, 24), self.CELLS, float_model=float_model)
        timings = sorted((d["nid2"], d["coarse_timing"]) for d in model.dispatched)
        self.assertEqual(timings, [(0, STRONG), (1, STRONG + 1500)])

    def test_shadow_ends_with_the_ssb(self):
        self.check(cand.CandModel(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0), False)

    def test_shadow_ends_with_the_ssb_float(self):
        self.check(cand.CandFloat(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0), True)

    # own symbols 7 dB under the PSS survive the 8 dB mask but stay out of the survivor maxima
    NEAR = [(0, STRONG, 10000.0, 2), (1, STRONG + 1500, 40.0, 2)]
    NEAR += [(nid2, STRONG + k * SYMBOL, 2000.0, 2) for k in (1, 2, 3) for nid2 in (0, 2)]

    def check_near(self, model, float_model):
        run(model, np.random.default_rng(8), range(4, 24), self.NEAR, float_model=float_model)
        timings = sorted((d["nid2"], d["coarse_timing"]) for d in model.dispatched)
        self.assertIn((1, STRONG + 1500), timings)
        self.assertIn((0, STRONG), timings)

    def test_own_symbols_cast_no_shadow(self):
        self.check_near(cand.CandModel(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0), False)

    def test_own_symbols_cast_no_shadow_float(self):
        self.check_near(cand.CandFloat(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0), True)

    # a second survivor 600 samples after the strong PSS, and a weak cell 1,000 samples after it
    def check_second(self, model, float_model, below_db):
        second = 10000.0 * 10.0 ** (-below_db / 10.0)
        cells = [(0, STRONG, 10000.0, 2), (2, STRONG + 600, second, 2), (1, STRONG + 1600, 40.0, 2)]
        run(model, np.random.default_rng(8), range(4, 26), cells, float_model=float_model)
        return sorted((d["nid2"], d["coarse_timing"]) for d in model.dispatched)

    def test_second_survivor(self):
        for float_model, kind in ((False, cand.CandModel), (True, cand.CandFloat)):
            with self.subTest(float_model=float_model):
                far = self.check_second(kind(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0), float_model, 5.0)
                self.assertEqual(far, [(0, STRONG), (1, STRONG + 1600), (2, STRONG + 600)])
                near = self.check_second(kind(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0), float_model, 2.0)
                self.assertEqual(near, [(0, STRONG), (2, STRONG + 600)])


class ClippedFrameTest(unittest.TestCase):
    # a strong PSS clipped by the ingress, with its own SSS and PBCH symbols only 2.5 dB under the
    # clipped peak, and a weak cell 1,500 samples (23 bins) after it
    CELLS = [(0, STRONG, 10000.0, 2), (1, STRONG + 1500, 40.0, 2)]
    CELLS += [(nid2, STRONG + k * SYMBOL, 10000.0 * 10.0 ** -0.25, 2) for k in (1, 2, 3) for nid2 in (0, 2)]
    # the block whose lags hold the strong PSS
    BLOCK = (STRONG + 27) // 256

    def dispatched(self, kind, float_model, loss):
        model = kind(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0)
        run(model, np.random.default_rng(9), range(4, 26), self.CELLS, float_model=float_model,
            loss={self.BLOCK: loss})
        return sorted((d["nid2"], d["coarse_timing"]) for d in model.dispatched)

    def test_shadow_of_a_clipped_frame(self):
        for float_model, kind in ((False, cand.CandModel), (True, cand.CandFloat)):
            with self.subTest(float_model=float_model):
                # unraised, the own symbols pass the mask and carry the shadow over the weak cell
                plain = self.dispatched(kind, float_model, 0)
                self.assertNotIn((1, STRONG + 1500), plain)
                self.assertGreater(len(plain), 2)
                # a window that kept half its amplitude is raised by 6 dB, the own symbols are masked
                # and the shadow ends with the SSB
                self.assertEqual(self.dispatched(kind, float_model, 8192), [(0, STRONG), (1, STRONG + 1500)])

    def test_raise_values(self):
        self.assertEqual([cand.clip_raise(d) for d in (0, 64, 8192, 12288, 16256)], [0, 4, 512, 1024, 3584])
        with self.assertRaises(ValueError):
            cand.clip_raise(16384)

        def shadow(loss):
            model = cand.CandModel(0x0C00, 0x1000, 8, 15, PERIOD, 1, 0)
            rng = np.random.default_rng(9)
            highest = 0
            for block in range(4, 16):
                model.block(128 * block, regions(rng, 128 * block, self.CELLS[:1]),
                            clip_loss=loss if block == self.BLOCK else 0)
                highest = max(highest, max(model.survivors))
            return highest

        plain = shadow(0)
        self.assertEqual([shadow(loss) - plain for loss in (64, 8192, 16256)], [4, 512, 3584])
        self.assertEqual(cand.CandModel.raised_level(65100, 3584), 65535)
        self.assertEqual(cand.CandFloat.raised_level(1000.0, 255), 1000.0 + 3 * cand.CandFloat.level_per_db)


class FloatTest(unittest.TestCase):
    def test_same_dispatches(self):
        cells = [(0, 3001, 30.0, 1), (1, 4201, 60.0, 3), (2, 5001, 200.0, 2)]
        fixed = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        floating = cand.CandFloat(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        run(fixed, np.random.default_rng(7), range(8, 30), cells)
        run(floating, np.random.default_rng(7), range(8, 30), cells, float_model=True)
        key = [(d["tag"], d["coarse_timing"], d["coarse_cfo"]) for d in fixed.dispatched]
        self.assertEqual(key, [(d["tag"], d["coarse_timing"], d["coarse_cfo"]) for d in floating.dispatched])
        for a, b in zip(fixed.dispatched, floating.dispatched):
            self.assertLess(abs(np.log2(cand.metric_value(a["metric"]) / b["metric"])), 0.05)


def code(exponent, mantissa):
    return (exponent << 16) | mantissa


def split(value):
    return value >> 16, value & 0xFFFF


def peak_code(mu):
    """the code of a peak metric as the metric format gives it"""
    k, f = mu >> 8, mu % 256
    if k >= 15:
        return code(k - 15, (256 + f) * 128)
    return code(0, (256 + f) << (k - 8) if k >= 8 else (256 + f) >> (8 - k))


def aligned_sum(a, b):
    """a (+) b by alignment of the smaller code to the larger and one carry"""
    (large_exp, large), (small_exp, small) = split(max(a, b)), split(min(a, b))
    total = large + (small >> (large_exp - small_exp))
    if total >= 1 << 16:
        large_exp, total = large_exp + 1, total >> 1
    if large_exp > 255:
        return code(255, 0xFFFF)
    return code(large_exp, total)


class MetricFormatTest(unittest.TestCase):
    def test_peak_codes(self):
        for mu in range(0, 42496):
            self.assertEqual(cand.metric_of(mu, 2048), peak_code(mu), mu)
        # either side of k = 15
        self.assertEqual(cand.metric_of(15 * 256 - 1, 2048), code(0, 511 << 6))
        self.assertEqual(cand.metric_of(15 * 256, 2048), code(0, 256 << 7))
        self.assertEqual(cand.metric_of(15 * 256 + 255, 2048), code(0, 511 << 7))
        self.assertEqual(cand.metric_of(16 * 256, 2048), code(1, 256 << 7))
        # the largest level without the raise over an empty floor
        self.assertEqual(cand.metric_of(40447, 0), code(150, 511 << 7))

    def test_exact_below_65536(self):
        for value in range(1 << 16):
            self.assertEqual(cand.metric_code(value), value)
            self.assertEqual(cand.metric_value(value), value)
        rng = np.random.default_rng(11)
        for a in rng.integers(0, 1 << 16, 2000):
            b = int(rng.integers(0, (1 << 16) - a))
            self.assertEqual(cand.metric_add(int(a), b), int(a) + b)
        self.assertEqual(cand.metric_add(65535, 0), 65535)
        self.assertEqual(cand.metric_add(65535, 1), code(1, 32768))
        self.assertEqual(cand.metric_add(32768, 32768), code(1, 32768))

    def test_sums_truncated(self):
        rng = np.random.default_rng(12)
        values = [int(v) << int(s) for v, s in zip(rng.integers(1, 1 << 20, 3000), rng.integers(0, 40, 3000))]
        for x, y in zip(values[::2], values[1::2]):
            a, b = cand.metric_code(x), cand.metric_code(y)
            total = cand.metric_add(a, b)
            self.assertEqual(total, aligned_sum(a, b))
            exact = cand.metric_value(a) + cand.metric_value(b)
            exponent, mantissa = split(total)
            self.assertEqual(mantissa, exact >> exponent)
            self.assertTrue(exponent == 0 or mantissa >> 15)
        # the addend loses its low bits, then vanishes, and the carry drops one bit
        self.assertEqual(cand.metric_add(code(3, 40000), code(0, 7)), code(3, 40000))
        self.assertEqual(cand.metric_add(code(3, 40000), code(0, 15)), code(3, 40001))
        self.assertEqual(cand.metric_add(code(20, 40000), code(2, 65535)), code(20, 40000))
        self.assertEqual(cand.metric_add(code(5, 65535), code(5, 3)), code(6, 32769))
        self.assertEqual(cand.metric_add(code(5, 65535), code(4, 3)), code(6, 32768))

    def test_code_order(self):
        rng = np.random.default_rng(13)
        values = sorted(int(v) << int(s) for v, s in zip(rng.integers(0, 1 << 24, 5000), rng.integers(0, 60, 5000)))
        codes = [cand.metric_code(v) for v in values]
        self.assertEqual(codes, sorted(codes))
        for v, c in zip(values, codes):
            exponent, mantissa = split(c)
            self.assertTrue(exponent == 0 or 32768 <= mantissa < 65536)
            self.assertLessEqual(cand.metric_value(c), v)
            self.assertLess(v, cand.metric_value(c) + (1 << exponent))
        # codes compare as their values across an exponent step
        self.assertLess(cand.metric_code(65535), cand.metric_code(65536))
        self.assertLess(code(1, 65535), code(2, 32768))

    def test_largest_code(self):
        top = code(255, 0xFFFF)
        self.assertEqual(cand.METRIC_CODE_MAX, top)
        self.assertEqual(cand.metric_code(0xFFFF << 255), top)
        self.assertEqual(cand.metric_code(1 << 272), top)
        self.assertEqual(cand.metric_add(top, top), top)
        self.assertEqual(cand.metric_add(top, 1), top)
        self.assertEqual(cand.metric_add(code(255, 40000), code(255, 40000)), top)
        self.assertEqual(cand.metric_add(code(254, 40000), code(254, 40000)), code(255, 40000))


FLAT = 1024
FLAT_LEVEL = 2560


def flat(peaks=()):
    """three regions of one noise power with exact peaks as (nid2, lag, power, hyp)"""
    out = []
    for nid2 in range(3):
        power = np.full(128, FLAT, dtype=np.int64)
        hyp = np.full(128, 2)
        for n, lag, value, h in peaks:
            if n == nid2:
                power[lag] = value
                hyp[lag] = h
        out.append((0, power, hyp))
    return out


def over(db):
    return int(FLAT * 10.0 ** (db / 10.0))


def occurrence(block, lag):
    return 2 * (128 * block + lag) - 27


def feed(model, blocks, peaks=None):
    for block in blocks:
        model.block(128 * block, flat((peaks or {}).get(block, ())))


def peak_metric(power):
    return cand.metric_of(cand.level(power, 0), FLAT_LEVEL)


class ArmedTest(unittest.TestCase):
    feed = staticmethod(feed)

    def model(self, merge=15, wanted=0, dispatch=0x1000):
        return cand.CandModel(0x0C00, dispatch, 10, merge, PERIOD, 1, wanted)

    def test_armed_then_requested(self):
        model = self.model()
        self.feed(model, range(6), {4: [(0, 120, over(30.0), 3)]})
        entry = model.lists[0][0]
        self.assertEqual((entry.state, entry.timing, entry.hyp), (cand.ARMED, occurrence(4, 120), 3))
        self.assertEqual(entry.peak, entry.metric)
        self.assertGreater(entry.metric, 0xFFFF)
        self.assertEqual(len(model.queue), 0)
        self.feed(model, [6])
        self.assertEqual(entry.state, cand.BUSY)
        self.assertEqual(list(model.queue), [{"nid2": 0, "id": entry.id, "metric": entry.metric, "retry": 0}])
        model.take(8)
        self.assertEqual((model.dispatched[0]["coarse_timing"], model.dispatched[0]["coarse_cfo"]),
                         (occurrence(4, 120), 2048))

    def test_first_block_end_that_meets_the_scan(self):
        # the block end after that of the armed peak's block for lag 0 to 112 with MERGE 15,
        # and two or three block ends after it with MERGE 200, split at lag 55
        for merge, lags in ((15, {0: 5, 112: 5, 113: 6, 127: 6}), (200, {0: 6, 55: 6, 56: 7, 127: 7})):
            for lag, due in lags.items():
                with self.subTest(merge=merge, lag=lag):
                    model = self.model(merge)
                    self.feed(model, range(due), {4: [(1, lag, over(30.0), 2)]})
                    listed = [e.state for e in model.lists[1] if e.state != cand.EMPTY]
                    self.assertEqual(listed, [cand.ARMED] if due > 5 else [])
                    self.assertEqual(len(model.queue), 0)
                    self.feed(model, [due])
                    self.assertEqual(model.lists[1][0].state, cand.BUSY)
                    self.assertEqual(len(model.queue), 1)

    def dispatch_of(self, first, second):
        """one entry from two peaks of list 2 in adjacent bins, 8 samples apart"""
        model = self.model()
        self.feed(model, range(7), {4: [(2, 61, first[0], first[1]), (2, 65, second[0], second[1])]})
        model.take(8)
        self.assertEqual(len(model.dispatched), 1)
        entry = model.lists[2][0]
        expected = cand.metric_add(cand.metric_of(cand.level(first[0], 0), FLAT_LEVEL),
                                   cand.metric_of(cand.level(second[0], 0), FLAT_LEVEL))
        self.assertEqual(entry.metric, expected)
        self.assertEqual(model.dispatched[0]["metric"], expected)
        return model.dispatched[0]["coarse_timing"], model.dispatched[0]["coarse_cfo"] >> 11

    def test_strongest_peak_of_one_occurrence(self):
        weak, strong = over(36.0), over(44.0)
        # a wrong hypothesis ahead of the cell's own stronger peak
        self.assertEqual(self.dispatch_of((weak, 4), (strong, 2)), (occurrence(4, 65), 0))
        # the stronger peak first
        self.assertEqual(self.dispatch_of((strong, 2), (weak, 4)), (occurrence(4, 61), 0))
        # a tie keeps the earlier
        self.assertEqual(self.dispatch_of((strong, 4), (strong, 2)), (occurrence(4, 61), 2))

    def test_stronger_peak_in_the_next_block(self):
        model = self.model()
        self.feed(model, range(6), {4: [(0, 126, over(36.0), 4)], 5: [(0, 2, over(44.0), 2)]})
        entry = model.lists[0][0]
        self.assertEqual((entry.state, entry.timing), (cand.ARMED, occurrence(4, 126)))
        self.feed(model, [6])
        model.take(8)
        self.assertEqual([(d["coarse_timing"], d["coarse_cfo"]) for d in model.dispatched], [(occurrence(5, 2), 0)])

    def test_flush_requests_armed_entries(self):
        for how in ("stop", "jump"):
            with self.subTest(how=how):
                model = self.model()
                self.feed(model, range(6), {4: [(0, 120, over(30.0), 2)]})
                # a retry long due is left to the next block end
                late = model.lists[1][0]
                late.state, late.metric, late.timing = cand.RETRY, 5000, occurrence(1, 0)
                self.assertEqual(model.lists[0][0].state, cand.ARMED)
                if how == "stop":
                    model.stop()
                else:
                    self.feed(model, [12])
                self.assertEqual(model.lists[0][0].state, cand.BUSY)
                self.assertEqual([(q["nid2"], q["retry"]) for q in model.queue][:1], [(0, 0)])
                if how == "stop":
                    self.assertEqual(late.state, cand.RETRY)
                    self.assertEqual(len(model.queue), 1)
                    self.feed(model, [12])
                self.assertEqual(late.state, cand.BUSY)
                self.assertEqual([(q["nid2"], q["retry"]) for q in model.queue], [(0, 0), (1, 1)])

    def test_no_scan_while_done(self):
        model = self.model(wanted=1)
        self.feed(model, range(6), {4: [(0, 10, over(30.0), 2), (1, 120, over(30.0), 2)]})
        model.take(8)
        self.assertEqual(len(model.dispatched), 1)
        armed = model.lists[1][0]
        self.assertEqual(armed.state, cand.ARMED)
        model.outcome(model.dispatched[0]["tag"], 1, cand.END_REPORTED)
        self.assertTrue(model.done)
        self.feed(model, range(6, 9))
        model.stop()
        self.assertEqual((armed.state, len(model.queue), model.retired_count), (cand.ARMED, 0, 0))
        # and a later peak leaves its entry waiting
        self.feed(model, range(20, 24), {21: [(2, 10, over(30.0), 2)]})
        self.assertEqual(model.lists[2][0].state, cand.WAITING)
        model.take(8)
        self.assertEqual(len(model.dispatched), 1)

    def test_armed_entries_not_pending(self):
        model = self.model()
        self.feed(model, range(6), {4: [(0, 10, over(30.0), 2), (1, 120, over(30.0), 2)]})
        model.take(8)
        model.outcome(model.dispatched[0]["tag"], 1, cand.END_IDENTITY)
        self.assertEqual([model.lists[0][0].state, model.lists[1][0].state], [cand.RETRY, cand.ARMED])
        self.assertEqual(model.retired_count, 1)
        model.clear()
        self.assertEqual(model.retired_count, 1)


class HeldPeakTest(unittest.TestCase):
    def model(self, merge=15, dispatch=0x4000):
        return cand.CandModel(0x0C00, dispatch, 10, merge, PERIOD, 1, 0)

    def test_strongest_peak_before_arming(self):
        # the cell's own peak first and under the threshold, then a weaker one at another
        # hypothesis that lifts the metric over it
        model = self.model()
        strong, weak = over(17.0), over(14.0)
        total = cand.metric_add(peak_metric(strong), peak_metric(weak))
        self.assertTrue(peak_metric(weak) < peak_metric(strong) < 0x4000 < total)
        feed(model, range(6), {4: [(2, 61, strong, 2), (2, 65, weak, 4)]})
        entry = model.lists[2][0]
        self.assertEqual((entry.state, entry.timing, entry.hyp, entry.peak),
                         (cand.BUSY, occurrence(4, 61), 2, peak_metric(strong)))
        model.take(8)
        self.assertEqual([(d["coarse_timing"], d["coarse_cfo"], d["metric"]) for d in model.dispatched],
                         [(occurrence(4, 61), 0, total)])

    def test_waiting_entry_holds_its_peak(self):
        model = self.model()
        feed(model, range(6), {4: [(0, 40, over(14.0), 3), (0, 44, over(17.0), 1), (0, 36 + 64, over(15.0), 4)]})
        listed = [e for e in model.lists[0] if e.state != cand.EMPTY]
        self.assertEqual([(e.state, e.timing, e.hyp, e.peak) for e in listed],
                         [(cand.WAITING, occurrence(4, 44), 1, peak_metric(over(17.0))),
                          (cand.WAITING, occurrence(4, 100), 4, peak_metric(over(15.0)))])
        self.assertEqual(model.dispatched + list(model.queue), [])

    def test_later_occurrence_replaces_a_stronger_held_peak(self):
        held, later = over(17.0), over(14.0)
        # the second base has the SSB-rate timing wrap between the two bursts
        for base in (0, (1 << 24) - 40):
            with self.subTest(base=base):
                model = self.model()
                feed(model, range(base, base + 6), {base + 4: [(0, 40, held, 2)]})
                entry = model.lists[0][0]
                first = occurrence(base + 4, 40) & cand.MASK32
                self.assertEqual((entry.state, entry.timing, entry.hyp, entry.peak),
                                 (cand.WAITING, first, 2, peak_metric(held)))
                # one burst period later, 4 samples after it, weaker and at another hypothesis
                feed(model, range(base + 75, base + 82), {base + 79: [(0, 42, later, 4)]})
                model.take(8)
                self.assertEqual([(d["coarse_timing"], d["coarse_cfo"]) for d in model.dispatched],
                                 [(occurrence(base + 79, 42) & cand.MASK32, 4096)])
                self.assertEqual(entry.peak, peak_metric(later))

    def test_occurrence_bound(self):
        # with MERGE 16 the peaks 16 samples either side of the entry's phase lie 32 samples
        # apart and belong to one occurrence
        model = self.model(merge=16)
        feed(model, range(6), {4: [(1, 36, over(14.0), 2)]})
        feed(model, range(75, 82), {79: [(1, 28, over(17.0), 3), (1, 44, over(14.0), 4)]})
        model.take(8)
        self.assertEqual([(d["coarse_timing"], d["coarse_cfo"]) for d in model.dispatched],
                         [(occurrence(79, 28), 2048)])
        self.assertEqual(occurrence(79, 44) - occurrence(79, 28), 2 * 16)

    def test_replacement_takes_the_peak(self):
        model = self.model(dispatch=0xFFFF)
        for position, entry in enumerate(model.lists[1]):
            entry.state = cand.WAITING
            entry.metric = 5000 - 100 * position
            entry.phase = 1000 * position
            entry.timing, entry.hyp, entry.peak = 123456, 1, 4000
            entry.retries, entry.exclude = 2, 1
        tag = model.lists[1][15].id
        peak = cand.Peak(1, 20, 4 * FLAT, 0, 3, FLAT_LEVEL)
        model._update({"index": 256, "phase": 500, "bins": None}, peak, FLAT_LEVEL + 1200)
        entry = model.find(16 + tag)[1]
        metric = cand.metric_of(FLAT_LEVEL + 1200, FLAT_LEVEL)
        self.assertEqual((entry.state, entry.metric, entry.phase, entry.timing, entry.hyp, entry.peak,
                          entry.retries, entry.exclude),
                         (cand.WAITING, metric, 500 + 40 - 27, 2 * (256 + 20) - 27, 3, metric, 0, 0))

    def test_outcomes_to_waiting_clear_the_peak(self):
        # a cell armed at a flush, answered, and its next peak of the same occurrence in the
        # block after the flush, weaker and at another hypothesis
        endings = {"stale": {"created": 0, "code": cand.END_REPORTED},
                   "frequency": {"created": 1, "code": cand.END_FREQ},
                   "duplicate": {"created": 1, "code": cand.END_DUPLICATE},
                   "dropped": {"created": 1, "code": cand.END_DROPPED},
                   "aborted": {"created": 1, "code": cand.END_ABORTED}}
        for name, ending in endings.items():
            with self.subTest(ending=name):
                model = self.model(dispatch=0x1000)
                feed(model, range(5), {4: [(1, 126, over(30.0), 2)]})
                model.stop()
                model.take(8)
                self.assertEqual([d["coarse_timing"] for d in model.dispatched], [occurrence(4, 126)])
                model.outcome(model.dispatched[0]["tag"], **ending)
                entry = model.lists[1][0]
                self.assertEqual((entry.state, entry.peak, entry.timing), (cand.WAITING, 0, occurrence(4, 126)))
                feed(model, range(5, 8), {5: [(1, 2, over(25.0), 3)]})
                model.take(8)
                self.assertEqual([(d["coarse_timing"], d["coarse_cfo"]) for d in model.dispatched[1:]],
                                 [(occurrence(5, 2), 2048)])

    def test_retry_entry_replaced(self):
        # list 2: 13 entries busy, five of them with queued requests, and 3 awaiting a retry,
        # 23 to 26 dB over the floor
        model = self.model(dispatch=0x1000)
        retrying = (4, 9, 14)
        for position, entry in enumerate(model.lists[2]):
            entry.state = cand.RETRY if position in retrying else cand.BUSY
            entry.metric = cand.metric_of(FLAT_LEVEL + 2210 - 17 * position, FLAT_LEVEL)
            entry.phase = 1000 * position
            entry.timing = 5000 + 1000 * position
            if entry.state == cand.RETRY:
                entry.retries = 1
        for entry in model.lists[2][:6]:
            if entry.state == cand.BUSY:
                model.queue.append({"nid2": 2, "id": entry.id, "metric": entry.metric, "retry": 0})
        model.outstanding = 8
        self.assertEqual((model.retired, model.retired_count), (0, 3))
        weakest = model.lists[2][14].id
        peak = cand.Peak(2, 20, 4 * FLAT, 0, 2, FLAT_LEVEL)

        # a peak not above the weakest retry entry is dropped
        model._update({"index": 0, "phase": 17500, "bins": None}, peak, FLAT_LEVEL + 2210 - 17 * 14)
        self.assertEqual([e.state for e in model.lists[2]].count(cand.RETRY), 3)
        self.assertEqual((model.retired, model.retired_count), (0, 3))

        # a peak 37 dB over the floor at a new phase takes its place
        model._update({"index": 0, "phase": 17500, "bins": None}, peak, FLAT_LEVEL + 37 * 85)
        entry = model.find(32 + weakest)[1]
        self.assertEqual((entry.state, entry.metric, entry.retries, entry.phase),
                         (cand.ARMED, cand.metric_of(FLAT_LEVEL + 37 * 85, FLAT_LEVEL), 0, 17500 + 40 - 27))
        self.assertEqual(model.lists[2][0].id, weakest)
        self.assertEqual([e.id for e in model.lists[2] if e.state == cand.RETRY],
                         [model.lists[2][p].id for p in (5, 10)])
        self.assertEqual((model.retired, model.pending, model.retired_count), (1, 2, 3))

        # requested behind the queued requests, and a clear retires the two retries left
        feed(model, [0, 1])
        self.assertEqual([(q["id"], q["retry"]) for q in model.queue][-1], (weakest, 0))
        self.assertEqual(len(model.queue), 6)
        model.clear()
        self.assertEqual(model.retired_count, 3)

    def test_retry_entry_kept_for_a_weaker_entry(self):
        # the last replaceable entry is a waiting one after the retry entries
        model = self.model(dispatch=0x1000)
        for position, entry in enumerate(model.lists[0]):
            entry.state = (cand.BUSY, cand.RETRY)[position % 2] if position < 15 else cand.WAITING
            entry.metric = cand.metric_of(FLAT_LEVEL + 2210 - 17 * position, FLAT_LEVEL)
            entry.phase = 1000 * position
        waiting = model.lists[0][15].id
        peak = cand.Peak(0, 20, 4 * FLAT, 0, 2, FLAT_LEVEL)
        model._update({"index": 0, "phase": 17500, "bins": None}, peak, FLAT_LEVEL + 37 * 85)
        self.assertEqual(model.lists[0][0].id, waiting)
        self.assertEqual([e.state for e in model.lists[0]].count(cand.RETRY), 7)
        self.assertEqual((model.retired, model.retired_count), (0, 7))


class RankingTest(unittest.TestCase):
    def test_replaced_above_the_old_ceiling(self):
        # list 0 holds 15 entries busy or in retry and, last, one waiting with the metric of a
        # peak 24.2 dB over the floor; a peak 36 dB over it at a new phase replaces the waiting
        # entry and leaves the retries
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        held = cand.metric_of(FLAT_LEVEL + 2058, FLAT_LEVEL)
        new = cand.metric_of(FLAT_LEVEL + 3060, FLAT_LEVEL)
        self.assertTrue(0xFFFF < cand.metric_value(held) < cand.metric_value(new))
        for position, entry in enumerate(model.lists[0]):
            entry.state = (cand.BUSY, cand.RETRY)[position % 2] if position < 15 else cand.WAITING
            entry.metric = cand.metric_of(FLAT_LEVEL + 3400 - 20 * position, FLAT_LEVEL) if position < 15 else held
            entry.phase = 1000 * position
        tag = model.lists[0][15].id
        peak = cand.Peak(0, 20, 4 * FLAT, 0, 2, FLAT_LEVEL)
        model._update({"index": 0, "phase": 500, "bins": None}, peak, FLAT_LEVEL + 3060)
        entry = model.find(tag)[1]
        self.assertEqual((entry.state, entry.metric, entry.phase), (cand.ARMED, new, 500 + 40 - 27))
        self.assertEqual([e.metric for e in model.lists[0]], sorted((e.metric for e in model.lists[0]), reverse=True))
        self.assertEqual([e.state for e in model.lists[0]].count(cand.RETRY), 7)
        self.assertEqual((model.retired, model.retired_count), (0, 7))
        # a stronger peak at another phase is dropped while the entry is armed, because the
        # retries before it are stronger still
        model._update({"index": 0, "phase": 7500, "bins": None}, peak, FLAT_LEVEL + 3080)
        self.assertEqual(model.find(tag)[1].phase, 500 + 40 - 27)
        self.assertEqual([e.state for e in model.lists[0]].count(cand.RETRY), 7)
        # a peak at 24.1 dB, under the last entry, is dropped
        model.lists[0][-1].state = cand.WAITING
        low = cand.metric_of(FLAT_LEVEL + 2047, FLAT_LEVEL)
        model._update({"index": 0, "phase": 9000, "bins": None}, peak, FLAT_LEVEL + 2047)
        self.assertTrue(all(e.metric != low for e in model.lists[0]))

    def test_lists_sorted_above_the_old_ceiling(self):
        # peaks 30 to 60 dB over the floor, weakest first, sorted strongest first
        model = cand.CandModel(0x0C00, 0x1000, 10, 15, PERIOD, 1, 0)
        peaks = {4 + i // 2: [] for i in range(16)}
        for i in range(16):
            peaks[4 + i // 2].append((0, 20 + 60 * (i % 2), over(30.0 + 2.0 * i), 2))
        for block in range(14):
            model.block(128 * block, flat(peaks.get(block, ())))
        model.take(16)
        entries = model.lists[0]
        self.assertEqual([e.timing for e in entries],
                         [occurrence(4 + i // 2, 20 + 60 * (i % 2)) for i in reversed(range(16))])
        self.assertTrue(all(cand.metric_value(e.metric) > 0xFFFF for e in entries))
        # requests of one block end leave in list order, the later and stronger first
        self.assertEqual([d["coarse_timing"] for d in model.dispatched[:2]], [occurrence(4, 80), occurrence(4, 20)])


if __name__ == "__main__":
    unittest.main()
