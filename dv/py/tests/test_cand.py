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
            self.assertLess(abs(np.log2(a["metric"] / b["metric"])), 0.05)


if __name__ == "__main__":
    unittest.main()
