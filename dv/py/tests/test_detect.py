import unittest

import numpy as np

import synth
from ffmodel import chain, sss

CELL_IDS = (0, 7, 334, 503, 670, 1007)


def run_candidate(nid, ibar, bits, rng, antennas=2, lmax=8, known=False, ssb_index=-1,
                  cfo_sc=0.0, coarse_cfo=0, coarse_error=0):
    gains = rng.uniform(150, 300, antennas) * np.exp(2j * np.pi * rng.uniform(size=antennas))
    x = synth.stream(nid, ibar, bits, antennas, gains, cfo_sc=cfo_sc)
    x_re, x_im, exps = synth.quantize(x, 2)
    settings = chain.Settings(antennas=antennas, lmax=lmax)
    cand = chain.Candidate(coarse_timing=1024 + coarse_error, coarse_cfo=coarse_cfo, nid2=nid % 3,
                           nid_known=known, nid=nid if known else -1,
                           ssb_index_known=ssb_index >= 0, ssb_index=ssb_index)
    return chain.process(x_re, x_im, exps, 0, cand, settings)


class DetectTest(unittest.TestCase):
    def test_search_all_hypotheses(self):
        rng = np.random.default_rng(51)
        misses = []
        for nid in CELL_IDS:
            for ibar in range(8):
                bits = rng.integers(0, 2, 864)
                out = run_candidate(nid, ibar, bits, rng, antennas=1 + (ibar % 2),
                                    coarse_error=int(rng.integers(-8, 9)))
                if out["end"] != chain.END_REPORTED:
                    misses.append((nid, ibar, out["end"]))
                    continue
                det = out["dmrs"]
                wrong_bits = int(np.sum((det["soft"] < 0) != (bits == 1)))
                if (out["sss"]["nid"], det["issb"], wrong_bits, out["sync"]["fine_timing"]) != (nid, ibar, 0, 1024):
                    misses.append((nid, ibar, out["sss"]["nid"], det["issb"], wrong_bits,
                                   out["sync"]["fine_timing"]))
        self.assertEqual(misses, [])

    def test_tracking_known_cell(self):
        rng = np.random.default_rng(52)
        bits = rng.integers(0, 2, 864)
        out = run_candidate(505, 5, bits, rng, known=True, ssb_index=13, lmax=64)
        self.assertEqual(out["end"], chain.END_REPORTED)
        self.assertEqual(out["sss"]["nid"], 505)
        self.assertEqual(out["dmrs"]["issb"], 5)
        self.assertNotEqual(3 * out["sss"]["second_nid1"] + 505 % 3, 505)

        # the known N_ID of another cell fails the identity step
        x = synth.stream(505, 5, bits, 1, [200.0])
        x_re, x_im, exps = synth.quantize(x, 2)
        other = chain.process(x_re, x_im, exps, 0,
                         chain.Candidate(coarse_timing=1024, nid2=505 % 3, nid_known=True, nid=508),
                         chain.Settings())
        self.assertEqual(other["end"], chain.END_IDENTITY_FAIL)

    def test_lmax4_half_frame(self):
        rng = np.random.default_rng(53)
        bits = rng.integers(0, 2, 864)
        for ibar in (2, 6):
            out = run_candidate(41, ibar, bits, rng, lmax=4, known=True, ssb_index=2)
            self.assertEqual(out["dmrs"]["issb"], ibar)

    def test_cfo_estimate(self):
        rng = np.random.default_rng(54)
        bits = rng.integers(0, 2, 864)
        for cfo_sc in (-0.3, -0.05, 0.12, 0.45):
            out = run_candidate(222, 3, bits, rng, cfo_sc=cfo_sc)
            self.assertEqual(out["end"], chain.END_REPORTED)
            total = out["sync"]["cfo"] + out["dmrs"]["residual_cfo"]
            self.assertLess(abs(total / 4096.0 - cfo_sc), 0.005, cfo_sc)

    def test_noise_averages(self):
        # quality 512 at a single lag, SSS and DMRS metrics about 1.0 (256) on noise
        rng = np.random.default_rng(55)
        settings = chain.Settings(half_range=0, pss_quality_min=0, sss_metric_min=0,
                                  dmrs_metric_min=0, antennas=2)
        quality, sss_metrics, dmrs_metrics = [], [], []
        for trial in range(60):
            x = 60.0 * (rng.standard_normal((2, 3072)) + 1j * rng.standard_normal((2, 3072)))
            x_re, x_im, exps = synth.quantize(x, 1)
            out = chain.process(x_re, x_im, exps, 0, chain.Candidate(coarse_timing=1024, nid2=trial % 3),
                                settings)
            quality.append(out["sync"]["pss_quality"])
            energy = out["sss"]["energy"]
            sss_metrics += [sss.ratio(int(p) << 10, energy) for p in out["sss"]["power"][:50]]
            dmrs_metrics += out["dmrs"]["metrics"].tolist()
        self.assertLess(abs(np.mean(quality) / 512.0 - 1.0), 0.2)
        self.assertLess(abs(np.mean(sss_metrics) / 256.0 - 1.0), 0.1)
        self.assertLess(abs(np.mean(dmrs_metrics) / 256.0 - 1.0), 0.1)


if __name__ == "__main__":
    unittest.main()
