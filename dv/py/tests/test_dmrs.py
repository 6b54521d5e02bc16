import unittest

import numpy as np
import py3gpp

import synth
from ffmodel import dmrs

# every v = N_ID mod 4 and every i_SSB, few enough for py3gpp's sequences to stay cheap
CELL_IDS = (0, 1, 2, 3, 338, 1007)
CASES = [(nid, (2 * number + half) % 8) for number, nid in enumerate(CELL_IDS) for half in (0, 1)]
QUARTER_TURNS = np.array([1, 1j, -1, -1j])


def flat_channel(nid, ibar, bits, gains, drift=0.0):
    """Integer REs [antenna, symbol, 240] of an SSB through a flat channel, with a phase step per symbol."""
    grid = synth.ssb_grid(nid, ibar, bits)
    steps = np.exp(2j * np.pi * drift * np.arange(4))
    return np.round(np.asarray(gains)[:, None, None] * steps[None, :, None] * grid[None])


def detect(res, nid, antennas, **options):
    words_re, words_im = synth.rebuf_words(res, nid % 3)
    return dmrs.dmrs_detect(words_re, words_im, nid, options.get("lmax", 8), options.get("ssb_index", -1),
                            0, antennas)


def estimate(out):
    return out["h_re"] + 1j * out["h_im"]


class ExactFlatChannelTest(unittest.TestCase):
    def test_channel_recovered_exactly(self):
        # h = 128 m (1 + j) makes the PSS, the SSS and the PSS estimate exact
        # integers and every QPSK RE round(181.02 m) times a unit, which equals
        # 181 m for m up to 25, so the DMRS, the scaled PSS and SSS values and
        # every average land on 181 m (1 + j) with no rounding left
        rng = np.random.default_rng(71)
        wrong = []
        for number, (nid, ibar) in enumerate(CASES):
            for m in (3, 12, 24, 25):
                antennas = 1 + (number + m) % 2
                turns = QUARTER_TURNS[rng.integers(0, 4, antennas)]
                bits = rng.integers(0, 2, 864)
                out = detect(flat_channel(nid, ibar, bits, 128 * m * (1 + 1j) * turns), nid, antennas)
                sigma = 13 - (181 * m).bit_length()
                truth = 181 * m * (1 + 1j) * turns * 2**sigma
                found = (out["sigma"], out["phase"], out["w"], out["w0"], out["issb"])
                if found != (sigma, 0, (1 << 14, 0), (1 << 14, 0), ibar):
                    wrong.append((nid, ibar, m, found))
                if not np.array_equal(estimate(out), np.repeat(truth[:, None], 60, axis=1)):
                    wrong.append((nid, ibar, m, "estimate"))
                if out["noise_power"] != 0 or np.any((out["soft"] < 0) != (bits == 1)):
                    wrong.append((nid, ibar, m, "soft bits"))
        self.assertEqual(wrong, [])

    def test_float_recovers_flat_channel(self):
        rng = np.random.default_rng(72)
        for nid in CELL_IDS:
            antennas = 2
            bits = rng.integers(0, 2, 864)
            gains = rng.uniform(0.5, 2.0, antennas) * np.exp(2j * np.pi * rng.uniform(size=antennas))
            drift = rng.uniform(-0.05, 0.05)
            grid = synth.ssb_grid(nid, 3, bits)
            steps = np.exp(2j * np.pi * drift * np.arange(4))
            res = gains[:, None, None] * steps[None, :, None] * grid[None]
            h_pss = py3gpp.nrPSS(nid % 3) * res[:, 0, 56:183]
            out = dmrs.dmrs_detect_float(res, h_pss, nid)
            truth = np.sqrt(2.0) * gains * steps[2]
            self.assertEqual(out["issb"], 3)
            self.assertLess(abs(out["phase"] / 65536.0 - 2 * drift), 1e-9)
            self.assertLess(np.abs(out["h"] - truth[:, None]).max(), 1e-9)


class RoundedFlatChannelTest(unittest.TestCase):
    def check(self, drift_range, seed):
        # input rounding eps per component in the normalized scale; the DMRS
        # product doubles it, the average adds two roundings and the filter's
        # absolute tap sum of 1.5 and its own rounding give 3 eps + 2; the
        # relative term covers 181/128, K(j), the rotators and a phase drift
        # measured to 2^-16 turn
        rng = np.random.default_rng(seed)
        wrong = []
        sigmas = set()
        for trial in range(48):
            nid, ibar = CASES[trial % len(CASES)]
            antennas = 1 + trial % 2
            bits = rng.integers(0, 2, 864)
            level = np.exp(rng.uniform(np.log(30.0), np.log(20000.0)))
            gains = level * rng.uniform(0.5, 1.0, antennas) * np.exp(2j * np.pi * rng.uniform(size=antennas))
            drift = rng.uniform(-drift_range, drift_range)
            out = detect(flat_channel(nid, ibar, bits, gains, drift), nid, antennas)
            sigma = out["sigma"]
            sigmas.add(sigma)
            eps = 0.5 * 2.0**sigma + (0.5 if sigma < 0 else 0.0)
            truth = np.sqrt(2.0) * gains * np.exp(4j * np.pi * drift) * 2.0**sigma
            error = estimate(out) - truth[:, None]
            bound = 3 * eps + 2 + np.abs(truth[:, None]) / 2048
            if np.any(np.abs(error.real) > bound) or np.any(np.abs(error.imag) > bound):
                wrong.append((trial, sigma, float(np.abs(error).max())))
            if out["issb"] != ibar or np.any((out["soft"] < 0) != (bits == 1)):
                wrong.append((trial, "detection"))
        self.assertEqual(wrong, [])
        self.assertTrue(min(sigmas) < 0 < max(sigmas), sigmas)

    def test_flat_channel(self):
        self.check(0.0, 73)

    def test_estimate_at_phase_of_symbol_two(self):
        self.check(0.03, 74)


class EstimateStructureTest(unittest.TestCase):
    def test_pilot_classes(self):
        for v in range(4):
            band = dmrs.band_pilots(v)
            k = v + 4 * band
            self.assertTrue(np.all((k >= 57) & (k <= 181)))
            self.assertEqual(len(band), 32 if v == 1 else 31)
            self.assertEqual(set(band) & set(dmrs.EDGE_PILOTS.tolist()), set())
            weights = dmrs.pilot_weights(v)
            self.assertEqual(sorted(set(weights.tolist())), [8192, 21845, 32768])

    def test_filter_response(self):
        # gain 1 at zero delay, 0.875 to 1.07 up to 16 SSB-rate samples, noise 0.62
        pilots = np.arange(60)
        for delay in np.linspace(0.0, 16.0, 65):
            ramp = np.exp(-2j * np.pi * 4 * delay * pilots / 256.0)
            gain = np.abs(dmrs.smooth_sums(ramp)[2:58] / 16.0 / ramp[2:58])
            self.assertTrue(np.all(gain >= 0.875 - 1e-12) and np.all(gain <= 1.0704), (delay, gain.min(), gain.max()))
        self.assertAlmostEqual(sum(tap * tap for tap in dmrs.SMOOTH_TAPS) / 256.0, 0.62, delta=0.005)
        level = np.full((1, 60), -12345, dtype=np.int64)
        self.assertTrue(np.array_equal((dmrs.smooth_sums(level)[:, 2:58] + 8) >> 4, level[:, 2:58]))


if __name__ == "__main__":
    unittest.main()
