import unittest

import numpy as np

import synth
from ffmodel import demod


class PssInvariantTest(unittest.TestCase):
    def test_aligned_noiseless_pss_is_127(self):
        rng = np.random.default_rng(41)
        bits = rng.integers(0, 2, 864)
        results = []
        for nid in (0, 1, 2, 300, 301, 302):
            for antennas in (1, 2):
                for trial in range(6):
                    amplitude = rng.uniform(40, 500)
                    gains = amplitude * np.exp(2j * np.pi * rng.uniform(size=antennas))
                    x = synth.stream(nid, 0, bits, antennas, gains)
                    x_re, x_im, exps = synth.quantize(x, 0)
                    advance = int(rng.integers(0, 19))
                    phase = int(rng.integers(0, 65536))
                    out = demod.demod(x_re, x_im, exps, 0,
                                      {"fine_timing": 1024, "cfo": 0, "nid2": nid % 3},
                                      advance, phase, antennas)
                    results.append((out["pss_metric"], nid, antennas, round(amplitude), advance))
        wrong = [r for r in results if r[0] != 127]
        self.assertEqual(wrong, [])

    def test_metric_function(self):
        h = np.full((2, 127), 1234)
        self.assertEqual(demod.pss_metric(h, -h), 127)
        self.assertEqual(demod.pss_metric(np.zeros((1, 127)), np.zeros((1, 127))), 0)
        signs = np.where(np.arange(127) % 2 == 0, 1, -1)
        self.assertLessEqual(demod.pss_metric(1000 * signs[None, :], np.zeros((1, 127))), 1)


if __name__ == "__main__":
    unittest.main()
