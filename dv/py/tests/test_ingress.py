import unittest

import numpy as np

from ffmodel import ingress


def quantized(z):
    parts = np.stack((np.round(z.real), np.round(z.imag)), axis=-1)
    return np.clip(parts, -32768, 32767).astype(np.int16)


def tones(length, first, rate_scale, freqs, amplitude=4000.0):
    """Tones at subcarrier frequencies (of the SSB rate) sampled at the input rate."""
    m = first + np.arange(length)
    z = sum(amplitude * np.exp(2j * np.pi * f * m / (256.0 * rate_scale)) for f in freqs)
    return z, m


class IngressTest(unittest.TestCase):
    def test_group_delay_and_float_agreement(self):
        freqs = (-100.0, -37.5, 12.25, 90.0)
        for stages in range(7):
            scale = 1 << stages
            length = 256 * scale * 4
            z, _ = tones(length, 0, scale, freqs, 3000.0)
            out = ingress.run(quantized(z)[None], 0, stages, 0, 0, 1, 1)
            index = out["ssb_index"]
            self.assertGreater(index.size, 256)
            value = (out["ssb_mantissa"][0, 0] + 1j * out["ssb_mantissa"][0, 1]) * 2.0 ** out["ssb_exp"]
            when = index * scale - ingress.group_delay(stages)
            expected = sum(3000.0 * np.exp(2j * np.pi * f * when / (256.0 * scale)) for f in freqs)
            error = np.abs(value - expected)
            step = 2.0 ** out["ssb_exp"]
            # mantissa rounding plus the passband ripple of the chain (below 0.2 %)
            self.assertTrue(np.all(error <= 0.71 * step + 0.002 * 4 * 3000.0 + 4.0), stages)

    def test_float_chain(self):
        rng = np.random.default_rng(72)
        for stages in (1, 3):
            scale = 1 << stages
            length = 256 * scale * 4
            spectrum = np.zeros(length, dtype=complex)
            band = np.r_[1:length * 100 // (512 * scale), length - length * 100 // (512 * scale):length]
            spectrum[band] = rng.standard_normal(band.size) + 1j * rng.standard_normal(band.size)
            z = np.fft.ifft(spectrum)
            z *= 6000.0 / np.sqrt(np.mean(np.abs(z) ** 2))
            samples = quantized(z)[None]
            out = ingress.run(samples, 0, stages, 0x1234_5678, 0, 1, 1)
            index, ideal = ingress.ingress_float(samples, 0, stages, 0x1234_5678, 1)
            value = (out["ssb_mantissa"][0, 0] + 1j * out["ssb_mantissa"][0, 1]) * 2.0 ** out["ssb_exp"]
            reference = ideal[0, np.searchsorted(index, out["ssb_index"])]
            step = 2.0 ** out["ssb_exp"]
            # mantissa rounding, the 10-bit NCO phase (2 pi / 1,024) and the stage roundings
            bound = 0.71 * step + 2 * np.pi / 1024 * np.abs(reference) + 2.0
            self.assertTrue(np.all(np.abs(value - reference) <= bound), stages)

    def test_warmup(self):
        for stages in range(7):
            scale = 1 << stages
            block = 3
            latest = 256 * block * scale - ingress.warmup_samples(stages)
            for start, whole in ((latest, True), (latest + 2, False)):
                length = 256 * scale * (block + 2) - start
                length -= length % 2
                rng = np.random.default_rng(stages)
                z = 2000.0 * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
                out = ingress.run(quantized(z)[None], start, stages, 0, 0, 1, 1)
                first = int(out["ssb_index"][0])
                self.assertEqual(first == 256 * block, whole, (stages, start))
                if whole:
                    self.assertEqual(int(out["ssb_index"][255]), 256 * block + 255)

    def test_exponent_from_previous_block(self):
        stages = 1
        length = 256 * 2 * 6
        z, _ = tones(length, 0, 2, (10.0,), 100.0)
        z[256 * 2 * 3:] *= 64.0
        out = ingress.run(quantized(z)[None], 0, stages, 0, 0, 1, 1)
        blocks = out["ssb_index"] >> 8
        exps = {int(b): int(out["ssb_exp"][blocks == b][0]) for b in np.unique(blocks)}
        peaks = {}
        produced = out["produced_index"] >> 8
        for b in np.unique(produced):
            peaks[int(b)] = int(np.abs(out["produced_values"][:, :, produced == b]).max())
        for b, e in exps.items():
            self.assertEqual(e, ingress.block_exponent(peaks[b - 1], 1, 0), b)
        self.assertGreater(out["saturated"], 0)

    def test_clip_depth(self):
        # rounded values 511, 512, -512, -513, 1023, 1024, -1025 and 2^17 at exponent 0, and -2^17 at 1
        values = np.array([511, 512, -512, -513, 1023, 1024, -1025, 1 << 17, -(1 << 17)], dtype=np.int64)
        exps = np.array([0, 0, 0, 0, 0, 0, 0, 0, 1], dtype=np.int64)
        self.assertEqual(ingress.clip_depth(values, exps).tolist(), [0, 1, 0, 1, 1, 2, 2, 7, 7])
        _, clipped = ingress.mantissa(values, exps)
        self.assertEqual((ingress.clip_depth(values, exps) > 0).tolist(), clipped.tolist())

    def test_floor_and_headroom(self):
        self.assertEqual(ingress.block_exponent(0, 1, 0), 0)
        self.assertEqual(ingress.block_exponent(255, 1, 0), 0)
        self.assertEqual(ingress.block_exponent(256, 1, 0), 1)
        self.assertEqual(ingress.block_exponent(1 << 17, 7, 0), 15)
        self.assertEqual(ingress.block_exponent(3, 0, 9), 9)

    def test_nco_moves_tone_to_dc(self):
        stages = 2
        scale = 4
        length = 256 * scale * 4
        offset = 40.0
        z, _ = tones(length, 0, scale, (offset,), 8000.0)
        step = int(round(-offset / (256.0 * scale) * 2**32)) & 0xFFFF_FFFF
        out = ingress.run(quantized(z)[None], 0, stages, step, 0, 1, 1)
        value = out["ssb_mantissa"][0, 0] + 1j * out["ssb_mantissa"][0, 1]
        spectrum = np.abs(np.fft.fft(value[:256]))
        self.assertEqual(int(np.argmax(spectrum)), 0)

    def test_dropped_beat_marks_bad(self):
        stages = 2
        scale = 4
        length = 256 * scale * 5
        rng = np.random.default_rng(71)
        z = 2000.0 * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        beats = length // 2
        received = np.ones(beats, dtype=bool)
        drop = 256 * scale * 3 // 2 + 100
        received[drop] = False
        out = ingress.run(quantized(z)[None], 0, stages, 0, 0, 1, 1, received=received)
        index = out["ssb_index"]
        bad = out["ssb_bad"]
        gap_low, gap_high = 2 * drop, 2 * drop + 1
        inputs = index * scale
        touched = (inputs - 2 * ingress.group_delay(stages) <= gap_high) & (inputs >= gap_low)
        self.assertTrue(np.all(bad[touched]))
        self.assertTrue(np.any(bad))
        self.assertFalse(np.any(bad[inputs < gap_low]))
        self.assertFalse(np.any(bad[inputs - 2 * ingress.group_delay(stages) > gap_high + scale]))
        missing = set(range(int(index[0]), int(index[-1]) + 1)) - set(index.tolist())
        self.assertEqual(missing, {n // scale for n in range(gap_low, gap_high + 1) if n % scale == 0})

    def test_search_stage(self):
        stages = 1
        length = 256 * 2 * 5
        z, _ = tones(length, 0, 2, (20.0,), 5000.0)
        out = ingress.run(quantized(z)[None], 0, stages, 0, 0, 1, 1)
        k = out["search_index"]
        self.assertTrue(set((2 * k).tolist()) <= set(out["ssb_index"].tolist()))
        self.assertEqual(k.size, np.count_nonzero(out["ssb_index"] % 2 == 0))
        value = (out["search_mantissa"][0, 0] + 1j * out["search_mantissa"][0, 1]) * 2.0 ** out["search_exp"]
        when = (2 * k - ingress.SEARCH_DELAY) * 2 - ingress.group_delay(stages)
        expected = 5000.0 * np.exp(2j * np.pi * 20.0 * when / 512.0)
        self.assertLess(np.abs(value - expected).max(), 0.71 * 2.0 ** out["search_exp"].max() + 30.0)

    def test_interface_lists(self):
        z, _ = tones(2048, 0, 1, (5.0,), 1000.0)
        result = ingress.ingress(quantized(z)[None], 0, 0, 0, 0, 1, 1)
        n, exp, bad, mantissa = result["ssb"][0]
        self.assertEqual((n, bad), (256, False))
        self.assertEqual(mantissa.shape, (1, 2))
        self.assertEqual(ingress.warmup_samples(3), 2298)


if __name__ == "__main__":
    unittest.main()
