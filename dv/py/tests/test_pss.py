import unittest

import numpy as np
import py3gpp

from ffmodel import ingress, pss

LEVEL = 3000.0


def py3gpp_table():
    table = np.zeros((3, 256, 2), dtype=np.int64)
    for nid2 in range(3):
        grid = np.zeros(128, dtype=complex)
        d = np.asarray(py3gpp.nrPSS(nid2), dtype=float)
        grid[(np.arange(127) - 64) % 128] = d
        spectrum = np.fft.fft(np.concatenate((128 * np.fft.ifft(grid), np.zeros(128))))
        table[nid2, :, 0] = np.floor(4 * spectrum.real + 0.5)
        table[nid2, :, 1] = np.floor(-4 * spectrum.imag + 0.5)
    return table


def pss_stream(nid2, start, length, cfo=0.0, antennas=1, gains=None, noise=0.0, rng=None):
    """Search-rate samples [ant, length] with the PSS useful part starting at search index start."""
    x = np.zeros((antennas, length), dtype=complex)
    useful = pss.useful_part(nid2)
    gains = np.ones(antennas) if gains is None else np.asarray(gains)
    for antenna in range(antennas):
        x[antenna, start:start + 128] = gains[antenna] * useful
    x = x * np.exp(2j * np.pi * cfo * np.arange(length) / 128.0)
    if noise:
        x = x + noise * (rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape)) / np.sqrt(2)
    return x


def quantize(x, exp):
    """One run of (k, exp, mantissa) from complex samples at a fixed block exponent."""
    scaled = x / 2.0 ** exp
    mant = np.stack((np.clip(np.round(scaled.real), -512, 511), np.clip(np.round(scaled.imag), -512, 511)),
                    axis=1).astype(np.int64)
    return [(k, exp, mant[:, :, k]) for k in range(x.shape[1])]


def peak(beats, nid2=None):
    best = None
    for beat in beats:
        if nid2 is not None and beat["nid2"] != nid2:
            continue
        for lane in range(8):
            value = beat["power"][lane] * 4.0 ** beat["exp"]
            if best is None or value > best[0]:
                best = (value, beat["index"] + 8 * beat["group"] + lane, beat["hyp"][lane], beat["nid2"])
    return best


class TableTest(unittest.TestCase):
    def test_spectra_against_py3gpp(self):
        self.assertTrue(np.array_equal(pss.pss_spectra(), py3gpp_table()))

    def test_spectra_bounds(self):
        table = pss.pss_spectra()
        self.assertEqual(int(np.abs(table).max()), 1091)
        self.assertEqual(int(np.abs(table).sum(axis=-1).max()), 1095)

    def test_lag_to_ssb(self):
        self.assertEqual(pss.lag_to_ssb(128, 5), 239)
        self.assertEqual(pss.lag_to_ssb(0, 0), (1 << 32) - 27)
        self.assertEqual(pss.lag_to_ssb((1 << 31) - 8, 20), (1 << 32) - 3)
        self.assertEqual(pss.lag_to_ssb((1 << 31) - 8, 30), 17)

    def test_align(self):
        self.assertEqual(int(pss.align(7, 0)), 7)
        self.assertEqual(int(pss.align(6, 1)), 2)
        self.assertEqual(int(pss.align(5, 1)), 1)
        self.assertEqual(int(pss.align((1 << 33) - 1, 17)), 0)
        self.assertEqual(int(pss.align((1 << 33) - 1, 16)), 2)


class SearchTest(unittest.TestCase):
    def test_noiseless_peak_and_hypothesis(self):
        for nid2 in range(3):
            for cfo, hyp in ((0.0, 2), (0.5, 3), (-0.5, 1), (1.0, 4), (-1.0, 0)):
                x = pss_stream(nid2, 300, 768, cfo)
                beats = pss.pss_search([quantize(40 * x / 128, 0)], 1)
                value, lag, got_hyp, got_nid2 = peak(beats)
                self.assertEqual((lag, got_hyp, got_nid2), (300, hyp, nid2), (nid2, cfo))

    def test_scale(self):
        # a unit PSS aligned with a lag gives |c| = 127 x 128, so the power is 2^32 (127 x 128)^2
        x = pss_stream(1, 300, 768)
        out = pss.pss_search_float(0, x)
        best = max(float(regions[1][0].max()) for _, regions in out)
        self.assertAlmostEqual(best / (2.0 ** 32 * (127 * 128) ** 2), 1.0, places=9)
        beats = pss.pss_search([quantize(8 * x, 2)], 1)
        value = peak(beats, 1)[0] / 64
        self.assertLess(abs(10 * np.log10(value / best)), 0.1)

    def test_float_agrees(self):
        rng = np.random.default_rng(5)
        for antennas in (1, 2):
            x = pss_stream(2, 333, 1024, 0.3, antennas, rng.uniform(0.5, 1, antennas) * 8, 60.0, rng)
            run = quantize(x, 0)
            beats = pss.pss_search([run], antennas)
            exact = np.stack([m[:, 0] + 1j * m[:, 1] for _, _, m in run], axis=-1)
            fixed = pss.regions_of(beats)
            floating = dict(pss.pss_search_float(0, exact))
            for index, regions, _ in fixed:
                for nid2 in range(3):
                    exp, power, _ = regions[nid2]
                    reference, _ = floating[index][nid2]
                    error = power * 4.0 ** exp - reference
                    ratio = np.sqrt(np.mean(error ** 2) / np.mean(reference ** 2))
                    self.assertLess(ratio, 0.01, (antennas, index, nid2))

    def test_collector_rules(self):
        x = pss_stream(0, 300, 1280)
        run = quantize(x, 0)
        everything = pss.regions_of(pss.pss_search([run], 1))
        self.assertEqual([index for index, _, _ in everything], [128 * b for b in range(9)])
        # a gap inside block 4 loses blocks 4 and 5
        gap = run[:520] + run[530:]
        indices = [index for index, _, _ in pss.regions_of(pss.pss_search([gap], 1))]
        self.assertEqual(indices, [0, 128, 256, 640, 768, 896, 1024])
        # a second run loses the first block after it
        split = [run[:700], run[700:]]
        indices = [index for index, _, _ in pss.regions_of(pss.pss_search(split, 1))]
        self.assertEqual(indices, [0, 128, 256, 384, 768, 896, 1024])
        # an overflow drops block 6 and leaves block 7 without history
        indices = [index for index, _, _ in pss.regions_of(pss.pss_search([run], 1, dropped=[6]))]
        self.assertEqual(indices, [0, 128, 256, 384, 512, 896, 1024])
        # the unprocessed blocks do not change the others
        kept = {index: regions for index, regions, _ in everything}
        for index, regions, _ in pss.regions_of(pss.pss_search([gap], 1)):
            self.assertTrue(all(np.array_equal(a[1], b[1]) for a, b in zip(regions, kept[index])))

    def test_search_index_wrap(self):
        x = pss_stream(2, 300, 1024, -0.5)
        base = (1 << 32) - 512
        run = [((base + k) & 0xFFFF_FFFF, e, m) for k, e, m in quantize(30 * x, 0)]
        beats = pss.pss_search([run], 1)
        indices = sorted({beat["index"] for beat in beats})
        self.assertIn(0xFFFF_FF80, indices)
        self.assertIn(0, indices)
        value, lag, hyp, nid2 = peak(beats)
        self.assertEqual(((lag) & 0xFFFF_FFFF, hyp, nid2), ((base + 300) & 0xFFFF_FFFF, 1, 2))
        plain = pss.pss_search([quantize(30 * x, 0)], 1)
        self.assertEqual([b["power"] for b in beats], [b["power"] for b in plain])

    def test_ingress_search_stage_float(self):
        rng = np.random.default_rng(3)
        samples = np.round(rng.standard_normal((1, 4096, 2)) * 2000).astype(np.int64)
        out = ingress.run(samples, 0, 0, 0, 0, 1, 1)
        index, z = ingress.ingress_float(samples, 0, 0, 0, 1)
        search_index, values = ingress.search_float(index, z)
        fixed = (out["search_mantissa"][0, 0] + 1j * out["search_mantissa"][0, 1]) * 2.0 ** out["search_exp"]
        positions = np.searchsorted(search_index, out["search_index"])
        error = fixed - values[0, positions]
        self.assertLessEqual(np.abs(error.real).max(), 2.0 ** out["search_exp"].max())


if __name__ == "__main__":
    unittest.main()
