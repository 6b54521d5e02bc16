import unittest

import numpy as np

import synth
from ffmodel import fine_sync


def ring(x, exponent=2):
    return synth.quantize(x, exponent)


def fine_lag(out, half_range, fraction):
    """d_f from the lag powers by the span rule: four lags against the fraction of the peak and the noise floor."""
    power = [int(p) for p in out["lag_power"]]
    peak = max(power[3:])
    floor = int(out["energy"]) >> 4
    threshold = min(peak, max((fraction * peak) >> 8, floor))
    for position in range(3, len(power)):
        span = sum(power[position - 3:position + 1])
        if span >= threshold:
            return position - 3 - half_range
    return None


def run(x, coarse=1024, coarse_cfo=0, nid2=0, half_range=16, fraction=0x80):
    x_re, x_im, exps = ring(x)
    return fine_sync.fine_sync(x_re, x_im, exps, 0,
                               {"coarse_timing": coarse, "coarse_cfo": coarse_cfo, "nid2": nid2},
                               {"half_range": half_range, "peak_fraction": fraction, "quality_min": 0x800})


class FineSyncTest(unittest.TestCase):
    def setUp(self):
        self.bits = np.random.default_rng(101).integers(0, 2, 864)

    def test_cfo_over_the_split_half_range(self):
        for cfo_sc in (-0.6, -0.3, -0.05, 0.0, 0.2, 0.45, 0.6):
            for nid in (30, 31, 32):
                x = synth.stream(nid, 0, self.bits, 1, [240.0], cfo_sc=cfo_sc)
                out = run(x, nid2=nid % 3)
                # the span of four lags can reach the threshold up to three lags ahead of the peak
                self.assertEqual(out["d_peak"], 0)
                self.assertEqual(out["d_fine"], fine_lag(out, 16, 0x80))
                self.assertIn(out["fine_timing"], range(1021, 1025))
                self.assertLess(abs(out["cfo"] / 4096.0 - cfo_sc), 0.01, (cfo_sc, nid))

    def test_coarse_cfo_removed_first(self):
        for cfo_sc, coarse_sc in ((1.25, 1.0), (-1.25, -0.9), (0.8, 1.2)):
            x = synth.stream(400, 0, self.bits, 2, [200.0, 150j], cfo_sc=cfo_sc)
            out = run(x, coarse_cfo=round(coarse_sc * 4096), nid2=400 % 3)
            self.assertLess(abs(out["cfo"] / 4096.0 - cfo_sc), 0.01, cfo_sc)

    def test_earliest_path(self):
        early = synth.stream(90, 0, self.bits, 1, [10 ** (-4 / 20) * 240.0])
        late = np.roll(synth.stream(90, 0, self.bits, 1, [240.0j]), 5, axis=-1)
        x = early + late
        half = run(x, nid2=0, fraction=0x80)
        quarter = run(x, nid2=0, fraction=0x40)
        self.assertEqual(half["d_peak"], 5)
        # the earlier path, 4 dB weaker, is taken at both fractions
        for out, fraction in ((half, 0x80), (quarter, 0x40)):
            self.assertEqual(out["d_fine"], fine_lag(out, 16, fraction))
            self.assertIn(out["fine_timing"], range(1021, 1025))
        self.assertLessEqual(quarter["fine_timing"], half["fine_timing"])
        self.assertEqual(len(half["lag_power"]), 36)
        self.assertEqual(len(half["span_power"]), 33)
        self.assertEqual(int(np.argmax(half["lag_power"][3:])) - 16, half["d_peak"])

    def test_quality_of_a_clean_pss(self):
        # the sign replica's own loss on the exact PSS symbol sets the noiseless quality
        for nid in (6, 7, 8):
            r_re, r_im, p = fine_sync.replica(nid % 3)
            r = r_re + 1j * r_im
            halves = abs(np.vdot(r[:128], p[:128])) ** 2 + abs(np.vdot(r[128:], p[128:])) ** 2
            ideal = 65536.0 * halves / 256.0 / np.sum(np.abs(p) ** 2)
            out = run(synth.stream(nid, 0, self.bits, 1, [240.0]), nid2=nid % 3)
            self.assertLess(abs(out["pss_quality"] / ideal - 1.0), 0.01, nid)
            self.assertEqual(out["freq_fail"], 0)


if __name__ == "__main__":
    unittest.main()
