import unittest

import numpy as np

from ffmodel import fft


def frames_at_level(rng, count, level):
    re = rng.integers(-level, level, (count, 256))
    im = rng.integers(-level, level, (count, 256))
    return re, im


def error_and_bound(re, im, exp, inverse=False):
    """Largest bin error in output units, with B, S and the output exponent; the input scale is 2^0."""
    out_re, out_im, out_exp, shifts = fft.fft(re, im, exp, inverse)
    exact = fft.fft_float(re + 1j * im, 0, inverse)
    # the output unit is 2^(S - N) of the input unit
    unit = np.ldexp(1.0, out_exp - np.broadcast_to(exp, out_exp.shape))[..., None]
    error = np.abs((out_re + 1j * out_im) * unit - exact) / unit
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
        # small frames are raised to S = 5, and only a frame that the exponent cannot absorb keeps S = 0
        self.assertEqual(seen, {0, 5, 6, 7, 8, 9})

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
        # L = 9: raised by 1 to S = 5
        re = np.full(256, 1000)
        _, _, out_exp, shifts = fft.fft(re, re, 60)
        self.assertEqual((int(out_exp), int(shifts)), (63, 5))
        _, _, out_exp, shifts = fft.fft(re, re, 3)
        self.assertEqual((int(out_exp), int(shifts)), (3 + 5 - 1, 5))
        # L = 3 at exponent 0 cannot be raised, at exponent 4 it is raised by 4 only
        small = np.full(256, 9)
        _, _, out_exp, shifts = fft.fft(small, small, 0)
        self.assertEqual((int(out_exp), int(shifts)), (0, 0))
        _, _, out_exp, shifts = fft.fft(small, small, 4)
        self.assertEqual((int(out_exp), int(shifts), int(fft.normalization(small, small, 4))), (2, 5, 7))
        _, _, out_exp, shifts = fft.fft(small, small, 1)
        self.assertEqual((int(out_exp), int(shifts), int(fft.normalization(small, small, 1))), (0, 0, 1))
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
                spread = 256 * fft.error_bound(int(f_shift[frame])) * 2.0 ** int(f_exp[frame])
                own = fft.error_bound(int(b_shift[frame])) * 2.0 ** int(b_exp[frame])
                worst = np.abs(back[frame] - original[frame]).max() * 256.0
                self.assertLessEqual(worst, spread + own)

    def test_snr_figures(self):
        rng = np.random.default_rng(13)
        for level, shift, figure in ((32768, 9, 61.9), (512, 5, 62.1), (40, 5, 58.3), (8, 0, 30.4)):
            re, im = frames_at_level(rng, 100, level)
            out_re, out_im, out_exp, shifts = fft.fft(re, im, 0)
            self.assertTrue(np.all(shifts == shift))
            exact = np.fft.fft(re + 1j * im, axis=-1)
            got = (out_re + 1j * out_im) * np.ldexp(1.0, out_exp)[:, None]
            snr = 10 * np.log10(np.sum(np.abs(exact) ** 2) / np.sum(np.abs(got - exact) ** 2))
            print(f"samples within {level}: S = {shift}, {snr:.1f} dB")
            self.assertGreater(snr, figure - 1.0)


if __name__ == "__main__":
    unittest.main()
