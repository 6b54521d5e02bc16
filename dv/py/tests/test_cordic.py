import unittest

import numpy as np

from ffmodel import cordic

EXAMPLES = [
    (False, 131071, 0, 0x2000, (92681, 92681, 0)),
    (False, -131072, -131072, 0x6000, (185364, 0, 0)),
    (False, 1000, -2000, 0xC123, (-1971, -1055, 0)),
    (True, -131072, 0, 0, (131072, 0, 0x8000)),
    (True, 3, -4, 0, (5, 0, 0xDA40)),
    (True, 0, 0, 0, (0, 0, 0x4707)),
]


class CordicTest(unittest.TestCase):
    def test_examples(self):
        for vector, x, y, phase, expected in EXAMPLES:
            self.assertEqual(cordic.cordic(x, y, phase, vector), expected)

    def test_table(self):
        for i, value in enumerate(cordic.ARCTAN):
            self.assertEqual(value, round(np.arctan(2.0**-i) / (2 * np.pi) * 2**24))

    def _vectors(self, rng, count):
        x = rng.integers(-131072, 131072, count)
        y = rng.integers(-131072, 131072, count)
        magnitude = np.exp(rng.uniform(0, np.log(131071), count))
        angle = rng.uniform(0, 2 * np.pi, count)
        x2 = np.clip(np.round(magnitude * np.cos(angle)), -131072, 131071).astype(np.int64)
        y2 = np.clip(np.round(magnitude * np.sin(angle)), -131072, 131071).astype(np.int64)
        return np.concatenate((x, x2)), np.concatenate((y, y2))

    def test_rotation_bound(self):
        rng = np.random.default_rng(21)
        x, y = self._vectors(rng, 50000)
        phase = rng.integers(0, 65536, x.size)
        out_x, out_y, _ = cordic.cordic(x, y, phase, False)
        exact = (x + 1j * y) * np.exp(2j * np.pi * phase / 65536.0)
        limit = 2**18
        self.assertLessEqual(np.abs(out_x - np.clip(exact.real, -limit, limit - 1)).max(), 1.25)
        self.assertLessEqual(np.abs(out_y - np.clip(exact.imag, -limit, limit - 1)).max(), 1.25)

    def test_vectoring_bound(self):
        rng = np.random.default_rng(22)
        x, y = self._vectors(rng, 50000)
        keep = (x != 0) | (y != 0)
        x, y = x[keep], y[keep]
        magnitude, _, phase = cordic.cordic(x, y, 0, True)
        exact = np.abs(x + 1j * y)
        angle = (np.angle(x + 1j * y) / (2 * np.pi) * 65536.0) % 65536.0
        error = (phase - angle + 32768.0) % 65536.0 - 32768.0
        self.assertLessEqual(np.abs(magnitude - exact).max(), 0.75)
        self.assertTrue(np.all(np.abs(error) <= 0.75 + 1024.0 / exact))

    def test_float_counterpart(self):
        for vector, x, y, phase, expected in EXAMPLES[:5]:
            exact = cordic.cordic_float(x, y, phase, vector)
            if vector:
                self.assertLessEqual(abs(expected[0] - exact[0]), 0.75)
                angle_error = (expected[2] - exact[2] + 32768.0) % 65536.0 - 32768.0
                self.assertLessEqual(abs(angle_error), 0.75 + 1024.0 / exact[0])
            else:
                self.assertLessEqual(abs(expected[0] - exact[0]), 1.25)
                self.assertLessEqual(abs(expected[1] - exact[1]), 1.25)

    def test_scalar_matches_array(self):
        values = cordic.cordic(np.array([5000, -7]), np.array([-3, 900]), np.array([100, 40000]), False)
        for position, (x, y, p) in enumerate(((5000, -3, 100), (-7, 900, 40000))):
            single = cordic.cordic(x, y, p, False)
            self.assertEqual(single, (int(values[0][position]), int(values[1][position]), int(values[2][position])))


if __name__ == "__main__":
    unittest.main()
