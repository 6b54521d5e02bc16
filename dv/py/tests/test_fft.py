import unittest

import numpy as np

from ffmodel import fft


def frames_at_level(rng, count, level):
    re = rng.integers(-level, level, (count, 256))
    im = rng.integers(-level, level, (count, 256))
    return re, im


def error_and_bound(re, im, exp, inverse=False):
    out_re, out_im, out_exp, shifts = fft.fft(re, im, exp, inverse)
    exact = fft.fft_float(re + 1j * im, 0, inverse)
    got = (out_re + 1j * out_im) * np.ldexp(1.0, shifts)[..., None]
    error = np.abs(got - exact) / np.ldexp(1.0, shifts)[..., None]
    bound = np.array([fft.error_bound(int(s)) for s in np.ravel(shifts)]).reshape(shifts.shape)
    return error.max(axis=-1), bound, shifts, out_exp


class FftTest(unittest.TestCase):
    def test_bound_values(self):
        self.assertAlmostEqual(fft.error_bound(9), 10.8, places=1)
        self.assertAlmostEqual(fft.error_bound(3), 21.0, places=1)
        self.assertAlmostEqual(fft.error_bound(0), 143.9, places=1)

    def test_random_levels_within_bound(self):
        rng = np.random.default_rng(11)
        seen = set()
        for level in [2**k for k in range(4, 16)] + [32768]:
            for inverse in (False, True):
                re, im = frames_at_level(rng, 20, level)
                error, bound, shifts, _ = error_and_bound(re, im, 0, inverse)
                seen.update(int(s) for s in shifts)
                self.assertTrue(np.all(error <= bound), f"level {level} inverse {inverse}")
        self.assertEqual(seen, set(range(10)))

    def test_special_frames(self):
        n = np.arange(256)
        frames = []
        for value in (32767, -32768):
            frames.append((np.full(256, value), np.full(256, value)))
            frames.append((np.where(n == 0, value, 0), np.zeros(256, dtype=np.int64)))
            frames.append((np.where(n % 2 == 0, value, -value - 1), np.zeros(256, dtype=np.int64)))
        tone = np.exp(2j * np.pi * 37 * n / 256) * 32000
        frames.append((np.round(tone.real).astype(np.int64), np.round(tone.imag).astype(np.int64)))
        frames.append((np.zeros(256, dtype=np.int64), np.zeros(256, dtype=np.int64)))
        re = np.array([f[0] for f in frames])
        im = np.array([f[1] for f in frames])
        for inverse in (False, True):
            error, bound, _, _ = error_and_bound(re, im, 5, inverse)
            self.assertTrue(np.all(error <= bound))
            out_re, out_im, _, _ = fft.fft(re, im, 5, inverse)
            self.assertTrue(np.all(np.abs(out_re) < 23300) and np.all(np.abs(out_im) < 23300))

    def test_exponent(self):
        re = np.full(256, 1000)
        _, _, out_exp, shifts = fft.fft(re, re, 60)
        self.assertEqual(int(out_exp), min(63, 60 + int(shifts)))
        _, _, out_exp, _ = fft.fft(np.zeros(256, dtype=np.int64), np.zeros(256, dtype=np.int64), 7)
        self.assertEqual(int(out_exp), 7)

    def test_round_trip(self):
        rng = np.random.default_rng(12)
        for level in (512, 4096, 32768):
            re, im = frames_at_level(rng, 30, level)
            f_re, f_im, f_exp, f_shift = fft.fft(re, im, 0)
            b_re, b_im, b_exp, b_shift = fft.fft(f_re, f_im, f_exp, inverse=True)
            back = (b_re + 1j * b_im) * np.ldexp(1.0, b_exp)[:, None] / 256.0
            original = re + 1j * im
            # each sample: inverse bound plus the forward error spread by the inverse
            for frame in range(re.shape[0]):
                spread = 256 * fft.error_bound(int(f_shift[frame])) * 2.0 ** int(f_shift[frame])
                own = fft.error_bound(int(b_shift[frame])) * 2.0 ** int(b_exp[frame])
                worst = np.abs(back[frame] - original[frame]).max() * 256.0
                self.assertLessEqual(worst, spread + own)

    def test_snr_figures(self):
        rng = np.random.default_rng(13)
        for level, shift, target in ((32768, 9, 62.0 - 1.0), (512, 3, 61.1 - 1.0)):
            re, im = frames_at_level(rng, 100, level)
            out_re, out_im, _, shifts = fft.fft(re, im, 0)
            self.assertTrue(np.all(shifts == shift))
            exact = np.fft.fft(re + 1j * im, axis=-1)
            got = (out_re + 1j * out_im) * 2.0**shift
            snr = 10 * np.log10(np.sum(np.abs(exact) ** 2) / np.sum(np.abs(got - exact) ** 2))
            self.assertGreater(snr, target)


if __name__ == "__main__":
    unittest.main()
