import math
import unittest

import numpy as np

from ffmodel import meas


class LogarithmAccuracyTest(unittest.TestCase):
    def test_within_an_eightieth_of_a_db(self):
        rng = np.random.default_rng(91)
        values = list(range(1, 4096)) + [int(v) for v in rng.integers(1, 1 << 40, 20000)]
        values += [((256 + i) << k) + (1 << k) - 1 for i in range(256) for k in range(1, 24)]
        worst = max(((abs(meas.db(x, e) - 2560.0 * math.log10(x * 2.0**e)), x, e)
                     for x in values for e in (-85, -40, 0, 7)))
        self.assertLessEqual(worst[0], 3.2, f"{worst[0] / 256:.4f} dB at x = {worst[1]}, E = {worst[2]}")


if __name__ == "__main__":
    unittest.main()
