import unittest

import numpy as np
import py3gpp

from ffmodel import dmrs, fine_sync, ingress, sequences, sss


class SequenceTest(unittest.TestCase):
    def test_pss(self):
        for nid2 in range(3):
            self.assertTrue(np.array_equal(sequences.pss(nid2), py3gpp.nrPSS(nid2)))

    def test_sss_all_ids(self):
        for nid in range(1008):
            self.assertTrue(np.array_equal(sss.sss_sequence(nid), py3gpp.nrSSS(nid)), nid)

    def test_dmrs_sample_ids(self):
        for nid in (1, 506, 1007):
            for issb in range(8):
                bits = dmrs.dmrs_sequence(nid, issb)
                symbols = ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)
                self.assertTrue(np.allclose(symbols, py3gpp.nrPBCHDMRS(nid, issb)), (nid, issb))


class TableTest(unittest.TestCase):
    def test_nco_table(self):
        self.assertEqual(list(ingress.NCO_TABLE[[0, 128, 256]]), [32767, 23170, 0])

    def test_replica_and_bias(self):
        for nid2 in range(3):
            _, _, p = fine_sync.replica(nid2)
            parts = np.concatenate((p.real, p.imag))
            near = np.sort(np.abs(parts))
            self.assertLess(np.abs(p.imag[0]), 1e-6)
            self.assertLess(np.abs(p.imag[128]), 1e-6)
            self.assertGreater(near[2], 1e-3)
            self.assertEqual(fine_sync.split_bias(nid2), fine_sync.SPLIT_BIAS[nid2])

    def test_reciprocal_table(self):
        self.assertEqual(sss.RECIP_TABLE[0], 32640)
        self.assertEqual(sss.RECIP_TABLE[127], 16416)

    def test_ratio(self):
        rng = np.random.default_rng(31)
        for _ in range(2000):
            d = int(rng.integers(1, 1 << 40))
            n = int(d * rng.uniform(0.01, 200.0))
            value = sss.ratio(n, d)
            exact = 256.0 * n / d
            if exact < 65535 and exact > 256:
                self.assertLess(abs(value - exact) / exact, 0.004)
        self.assertEqual(sss.ratio(0, 5), 0)
        self.assertEqual(sss.ratio(1 << 40, 1), 65535)

    def test_rotator_table(self):
        c, s = fine_sync.rotator_cos_sin(np.arange(1024))
        angle = 2 * np.pi * np.arange(1024) / 1024
        self.assertLessEqual(np.abs(c - 2047 * np.cos(angle)).max(), 0.5)
        self.assertLessEqual(np.abs(s - 2047 * np.sin(angle)).max(), 0.5)

    def test_halfband_dc_gain(self):
        for taps, gain in ((ingress.HALFBAND_LONG, 0.9992), (ingress.HALFBAND_MID, 0.9998),
                           (ingress.HALFBAND_SHORT, 0.9996)):
            self.assertAlmostEqual((32768 + 2 * sum(taps)) / 65536.0, gain, places=4)

    def test_halfband_alias_rejection(self):
        for taps, edge, floor_db in ((ingress.HALFBAND_LONG, 112, 61.0),
                                     (ingress.HALFBAND_MID, 60, 66.0),
                                     (ingress.HALFBAND_SHORT, 30, 66.0)):
            kernel = ingress._halfband_kernel(taps)
            freq = np.arange(256 - edge, 257) / 512.0
            response = np.abs(np.exp(-2j * np.pi * np.outer(freq, np.arange(kernel.size))) @ kernel)
            self.assertLess(20 * np.log10(response.max()), -floor_db)


if __name__ == "__main__":
    unittest.main()
