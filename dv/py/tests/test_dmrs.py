import unittest

import numpy as np
import py3gpp

import synth
from ffmodel import dmrs, sss
from test_detect import same_nid2_pair, spec_cancel, spec_sequence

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


def spec_normalized(words_re, words_im, antennas):
    """The normalized words [antenna][128][8] as complex ints, and sigma."""
    read = list(range(0, 30)) + list(range(32, 38)) + list(range(39, 55)) + list(range(56, 62)) \
        + list(range(64, 94)) + list(range(96, 112))
    top = 0
    for a in range(antennas):
        for word in read:
            for value in list(words_re[128 * a + word]) + list(words_im[128 * a + word]):
                value = int(value)
                top = max(top, (value if value >= 0 else -value - 1).bit_length())
    sigma = 13 - top

    def scale(value):
        value = int(value)
        return value << sigma if sigma >= 0 else (value + (1 << (-sigma - 1))) >> -sigma

    words = [[[complex(scale(words_re[128 * a + w][e]), scale(words_im[128 * a + w][e])) for e in range(8)]
              for w in range(128)] for a in range(antennas)]
    return words, sigma


def spec_re(words, a, symbol, k):
    value = words[a][32 * (symbol - 1) + k // 8][k % 8]
    return int(value.real), int(value.imag)


def spec_pilots(nid, issb):
    """r_i(m) as integer pairs, sqrt(2) times py3gpp's PBCH DMRS."""
    values = np.sqrt(2.0) * np.asarray(py3gpp.nrPBCHDMRS(nid, issb))
    return [(int(round(x.real)), int(round(x.imag))) for x in values]


def spec_cells(words, nid, exclude_nid1, antennas):
    """S_a(j) of the band pilots, from the SSS with the excluded cell's SSS removed."""
    v = nid % 4
    d = spec_sequence(nid)
    d_0 = spec_sequence(3 * exclude_nid1 + nid % 3)
    cells = {}
    for a in range(antennas):
        y_re = [spec_re(words, a, 2, 56 + n)[0] for n in range(127)]
        y_im = [spec_re(words, a, 2, 56 + n)[1] for n in range(127)]
        c_re, c_im = spec_cancel(y_re, y_im, d_0)
        s = [(d[n] * c_re[n], d[n] * c_im[n]) for n in range(127)]
        for j in range(60):
            k = v + 4 * j
            if 57 <= k <= 181:
                n = k - 56
                cells[a, j] = (sum(s[m][0] for m in (n - 1, n, n + 1)), sum(s[m][1] for m in (n - 1, n, n + 1)))
    return cells


def spec_coherent(words, nid, cells, antennas):
    """M_F of the eight hypotheses and E_F."""
    v = nid % 4
    band = sorted({j for _, j in cells})
    f = {}
    energy = 0
    for symbol, offset in ((1, 0), (3, 84)):
        vq = {}
        for j in band:
            total_re = total_im = 0
            for a in range(antennas):
                y_re, y_im = spec_re(words, a, symbol, v + 4 * j)
                s_re, s_im = cells[a, j]
                total_re += y_re * s_re + y_im * s_im
                total_im += y_im * s_re - y_re * s_im
            vq[j] = ((total_re + 2048) >> 12, (total_im + 2048) >> 12)
            energy += 2 * (vq[j][0] ** 2 + vq[j][1] ** 2)
        for i in range(8):
            r = spec_pilots(nid, i)
            f[symbol, i] = (sum(vq[j][0] * r[offset + j][0] + vq[j][1] * r[offset + j][1] for j in band),
                            sum(vq[j][1] * r[offset + j][0] - vq[j][0] * r[offset + j][1] for j in band))
    top = max((x if x >= 0 else -x - 1).bit_length() for pair in f.values() for x in pair)
    u = max(0, top - 16)
    metrics = []
    for i in range(8):
        power = sum((f[symbol, i][0] >> u) ** 2 + (f[symbol, i][1] >> u) ** 2 for symbol in (1, 3))
        metrics.append(sss.ratio(power << (2 * u), energy))
    return metrics, energy


def spec_estimate(words, nid, issb, cells, antennas):
    """H of an own-SSS candidate with w = w_0 = 2^14, where the rotations leave every value as it is."""
    v = nid % 4
    r = spec_pilots(nid, issb)
    out = np.zeros((antennas, 60), dtype=complex)
    for a in range(antennas):
        average = []
        for j in range(60):
            k = v + 4 * j
            values = []
            for symbol, m in ((1, j), (3, 84 + j)):
                y_re, y_im = spec_re(words, a, symbol, k)
                values.append((y_re * r[m][0] + y_im * r[m][1], y_im * r[m][0] - y_re * r[m][1]))
            if j < 12 or j >= 48:
                m = 60 + j if j < 12 else 24 + j
                y_re, y_im = spec_re(words, a, 2, k)
                values.append((y_re * r[m][0] + y_im * r[m][1], y_im * r[m][0] - y_re * r[m][1]))
                weight = 21845
            elif (a, j) in cells:
                s_re, s_im = cells[a, j]
                values.append(((2 * s_re * 181 + 64) >> 7, (2 * s_im * 181 + 64) >> 7))
                weight = 8192
            else:
                weight = 32768
            x_re = sum(value[0] for value in values)
            x_im = sum(value[1] for value in values)
            average.append(((x_re * weight + (1 << 15)) >> 16, (x_im * weight + (1 << 15)) >> 16))
        for j in range(60):
            if 2 <= j <= 57:
                taps = (-2, 5, 10, 5, -2)
                h_re = (sum(t * average[j + o - 2][0] for o, t in enumerate(taps)) + 8) >> 4
                h_im = (sum(t * average[j + o - 2][1] for o, t in enumerate(taps)) + 8) >> 4
                out[a, j] = complex(min(max(h_re, -32768), 32767), min(max(h_im, -32768), 32767))
            else:
                out[a, j] = complex(*average[j])
    return out


class OwnSssCandidateTest(unittest.TestCase):
    def test_coherent_test(self):
        # the weaker of two cells of one N_ID2, with the stronger cell's N_ID1 excluded
        rng = np.random.default_rng(75)
        for number, delay in enumerate((0, 6, 20)):
            antennas = 1 + number % 2
            res, _ = same_nid2_pair(rng, 231, 42, delay, antennas=antennas)
            words_re, words_im = synth.rebuf_words(res, 0)
            out = dmrs.dmrs_detect(words_re, words_im, 42, 8, -1, 0x700, antennas, exclude_nid1=77)
            words, sigma = spec_normalized(words_re, words_im, antennas)
            self.assertEqual(out["sigma"], sigma)
            cells = spec_cells(words, 42, 77, antennas)
            own, energy = spec_coherent(words, 42, cells, antennas)
            self.assertEqual(out["own_energy"], energy, delay)
            self.assertEqual(out["own_metrics"].tolist(), own, delay)
            combined = [min(65535, max(0, int(m) + f - 256)) for m, f in zip(out["metrics"], own)]
            self.assertEqual(out["measured_metrics"].tolist(), combined)
            best = max(range(8), key=lambda i: (combined[i], -i))
            self.assertEqual((out["issb"], out["dmrs_metric"], out["fail"]), (best, combined[best], 0), delay)
            self.assertEqual(best, 3)

    def test_allowed_hypotheses(self):
        rng = np.random.default_rng(76)
        res, _ = same_nid2_pair(rng, 231, 42, 6)
        words_re, words_im = synth.rebuf_words(res, 0)
        out = dmrs.dmrs_detect(words_re, words_im, 42, 4, 2, 0x700, 2, exclude_nid1=77)
        combined = out["measured_metrics"]
        best = 2 if combined[2] >= combined[6] else 6
        self.assertEqual((out["issb"], out["dmrs_metric"]), (best, int(combined[best])))

    def test_estimate_from_own_sss(self):
        # the exact flat channel of ExactFlatChannelTest, with the SSS of an absent cell removed: the
        # phase stays 0, so the estimate can be formed by hand from the rule E = 2 S
        rng = np.random.default_rng(77)
        for number, (nid, ibar) in enumerate(CASES[::2]):
            antennas = 1 + number % 2
            m = (3, 12, 25)[number % 3]
            turns = QUARTER_TURNS[rng.integers(0, 4, antennas)]
            bits = rng.integers(0, 2, 864)
            res = flat_channel(nid, ibar, bits, 128 * m * (1 + 1j) * turns)
            words_re, words_im = synth.rebuf_words(res, nid % 3)
            exclude = (nid // 3 + 100) % 336
            out = dmrs.dmrs_detect(words_re, words_im, nid, 8, -1, 0, antennas, exclude_nid1=exclude)
            self.assertEqual((out["w"], out["w0"], out["issb"]), ((1 << 14, 0), (1 << 14, 0), ibar))
            words, _ = spec_normalized(words_re, words_im, antennas)
            want = spec_estimate(words, nid, ibar, spec_cells(words, nid, exclude, antennas), antennas)
            self.assertTrue(np.array_equal(estimate(out), want), (nid, ibar))

    def test_other_candidate_unchanged(self):
        rng = np.random.default_rng(78)
        res, _ = same_nid2_pair(rng, 231, 42, 6)
        words_re, words_im = synth.rebuf_words(res, 0)
        out = dmrs.dmrs_detect(words_re, words_im, 42, 8, -1, 0x700, 2)
        self.assertNotIn("own_metrics", out)
        self.assertEqual(out["dmrs_metric"], int(out["metrics"][out["issb"]]))

    def test_float_own_sss(self):
        rng = np.random.default_rng(79)
        for delay in (0, 20):
            res, _ = same_nid2_pair(rng, 231, 42, delay, snr_db=None)
            words_re, words_im = synth.rebuf_words(res, 0)
            fixed = dmrs.dmrs_detect(words_re, words_im, 42, 8, -1, 0x700, 2, exclude_nid1=77)
            estimate_pss = np.asarray(py3gpp.nrPSS(0)) * res[:, 0, 56:183]
            ideal = dmrs.dmrs_detect_float(res, estimate_pss, 42, exclude_nid1=77)
            self.assertEqual(fixed["issb"], ideal["issb"])
            self.assertLess(abs(10 * np.log10(fixed["dmrs_metric"] / ideal["dmrs_metric"])), 0.5, delay)


if __name__ == "__main__":
    unittest.main()
