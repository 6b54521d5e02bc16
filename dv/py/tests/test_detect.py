import unittest

import numpy as np
import py3gpp

import synth
from ffmodel import chain, sss

CELL_IDS = (0, 7, 334, 503, 670, 1007)
THR_SSS = 0x800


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


def same_nid2_pair(rng, strong, weak, delay, level=600.0, snr_db=20.0, antennas=2, ibar=3, weak_db=-3.0):
    """Integer REs [antenna, symbol 0..3, 240] of two cells on flat channels, the weaker one delay samples later."""
    k = np.arange(240) - 120
    res = np.zeros((antennas, 4, 240), dtype=complex)
    weak_bits = rng.integers(0, 2, 864)
    for a in range(antennas):
        strong_gain = level * np.exp(2j * np.pi * rng.uniform())
        weak_gain = level * 10 ** (weak_db / 20) * np.exp(2j * np.pi * rng.uniform())
        res[a] += strong_gain * synth.ssb_grid(strong, ibar, rng.integers(0, 2, 864))
        res[a] += weak_gain * synth.ssb_grid(weak, ibar, weak_bits) * np.exp(-2j * np.pi * k * delay / 256.0)
    if snr_db is not None:
        sigma = level * 10 ** (-snr_db / 20) / np.sqrt(2)
        res += sigma * (rng.standard_normal(res.shape) + 1j * rng.standard_normal(res.shape))
    return np.round(res), weak_bits


def spec_sequence(nid):
    return [int(x) for x in np.round(np.real(py3gpp.nrSSS(nid)))]


def spec_cancel(v_re, v_im, d):
    """cancel(v, d) of the SSS detector section, one subcarrier at a time."""
    out_re, out_im = [], []
    for n in range(127):
        t_re = t_im = 0
        for k in range(-4, 5):
            if 0 <= n + k <= 126:
                weight = 1 if abs(k) == 4 else 2
                t_re += weight * d[n + k] * int(v_re[n + k])
                t_im += weight * d[n + k] * int(v_im[n + k])
        out_re.append(int(v_re[n]) - d[n] * ((t_re + 8) >> 4))
        out_im.append(int(v_im[n]) - d[n] * ((t_im + 8) >> 4))
    return out_re, out_im


def spec_products(re_re, re_im, antennas, width):
    """q(n) of the SSS detector section, narrowed to the given width."""
    z_re, z_im = [], []
    for n in range(127):
        total_re = total_im = 0
        for a in range(antennas):
            y = complex(int(re_re[128 * a + 39 + n // 8][n % 8]), int(re_im[128 * a + 39 + n // 8][n % 8]))
            h = complex(int(re_re[128 * a + 96 + n // 8][n % 8]), int(re_im[128 * a + 96 + n // 8][n % 8]))
            total_re += int(y.real) * int(h.real) + int(y.imag) * int(h.imag)
            total_im += int(y.imag) * int(h.real) - int(y.real) * int(h.imag)
        z_re.append(total_re)
        z_im.append(total_im)
    top = max((x if x >= 0 else -x - 1).bit_length() for x in z_re + z_im)
    shift = max(0, top - width)
    if shift == 0:
        return z_re, z_im, shift
    return ([(x + (1 << (shift - 1))) >> shift for x in z_re],
            [(x + (1 << (shift - 1))) >> shift for x in z_im], shift)


def spec_power(d, q_re, q_im):
    c_re = (sum(s * x for s, x in zip(d, q_re)) + 16) >> 5
    c_im = (sum(s * x for s, x in zip(d, q_im)) + 16) >> 5
    return c_re * c_re + c_im * c_im


class CancellationTest(unittest.TestCase):
    def test_cancel_rule(self):
        rng = np.random.default_rng(56)
        for trial in range(6):
            nid = int(rng.integers(0, 1008))
            d = spec_sequence(nid)
            bits = 14 if trial % 2 else 13
            v_re = rng.integers(-(1 << bits), (1 << bits) + 1, 127)
            v_im = rng.integers(-(1 << bits), (1 << bits) + 1, 127)
            if trial >= 4:
                # the largest values, signed to add up in the average
                v_re = np.array(d) * (1 << bits) * (1 - 2 * (trial % 2 == 0))
                v_im = -np.array(d) * (1 << bits)
            got_re, got_im = sss.sss_cancel(v_re, v_im, nid)
            want_re, want_im = spec_cancel(v_re, v_im, d)
            self.assertEqual(got_re.tolist(), want_re, trial)
            self.assertEqual(got_im.tolist(), want_im, trial)
            self.assertLessEqual(max(np.abs(got_re).max(), np.abs(got_im).max()), 1 << (bits + 1))

    def test_cancel_removes_flat_cell(self):
        # a cell on a flat channel leaves nothing away from the ends of the SSS
        d = np.array(spec_sequence(600))
        got_re, got_im = sss.sss_cancel(d * 1234, d * -567, 600)
        self.assertFalse(np.any(got_re[4:123]) or np.any(got_im[4:123]))
        self.assertTrue(np.any(got_re[:4]))

    def test_second_metric_and_retry(self):
        # the weaker cell ranks second and passes after the stronger cell's SSS is removed, and the
        # retry finds it; every field is checked against the rules worked out subcarrier by subcarrier
        rng = np.random.default_rng(57)
        for delay in (0, 6, 20):
            res, _ = same_nid2_pair(rng, 231, 42, delay)
            words_re, words_im = synth.rebuf_words(res, 0)
            first = sss.sss_detect(words_re, words_im, 0, -1, -1, THR_SSS, 2)
            self.assertEqual((first["nid"], first["second_nid1"], first["second_valid"]), (231, 14, 1), delay)

            q_re, q_im, shift = spec_products(words_re, words_im, 2, 14)
            self.assertEqual(shift, first["shift"])
            r_re, r_im = spec_cancel(q_re, q_im, spec_sequence(231))
            energy = sum(x * x for x in r_re + r_im)
            power = spec_power(spec_sequence(42), r_re, r_im)
            self.assertEqual((first["second_energy"], first["second_power"]), (energy, power), delay)
            self.assertEqual(first["second_metric"], sss.ratio(power << 10, energy))

            retry = sss.sss_detect(words_re, words_im, 0, 77, -1, THR_SSS, 2)
            self.assertEqual(retry["nid"], 42, delay)
            self.assertGreaterEqual(retry["sss_metric"], THR_SSS, delay)
            q_re, q_im, shift = spec_products(words_re, words_im, 2, 13)
            self.assertEqual(shift, retry["shift"])
            q_re, q_im = spec_cancel(q_re, q_im, spec_sequence(231))
            energy = sum(x * x for x in q_re + q_im)
            self.assertEqual(retry["energy"], energy)
            for nid1 in (14, 100, 335):
                self.assertEqual(int(retry["power"][nid1]), spec_power(spec_sequence(3 * nid1), q_re, q_im))
            self.assertEqual(int(retry["power"][77]), 0)
            second = retry["second_nid1"]
            self.assertEqual(retry["second_metric"], sss.ratio(int(retry["power"][second]) << 10, energy))
            self.assertEqual((retry["second_power"], retry["second_energy"]), (0, 0))

    def test_second_metric_without_a_second_cell(self):
        # with one cell the second N_ID1 is the best of 335 unrelated ones on the products, which the
        # cancellation leaves at a few times the 1.0 (256) of a single unrelated sequence
        rng = np.random.default_rng(58)
        metrics = []
        for trial in range(20):
            nid = int(rng.integers(0, 1008))
            res, _ = same_nid2_pair(rng, nid, nid, 0, snr_db=10.0, weak_db=-200.0)
            words_re, words_im = synth.rebuf_words(res, nid % 3)
            out = sss.sss_detect(words_re, words_im, nid % 3, -1, -1, THR_SSS, 2)
            self.assertEqual(out["nid"], nid)
            self.assertEqual(out["second_valid"], 0)
            metrics.append(out["second_metric"])
        self.assertLess(max(metrics), THR_SSS)
        self.assertLess(np.mean(metrics), 6 * 256)

    def test_tracking_and_failure_keep_the_ranking(self):
        rng = np.random.default_rng(59)
        res, _ = same_nid2_pair(rng, 231, 42, 6)
        words_re, words_im = synth.rebuf_words(res, 0)
        track = sss.sss_detect(words_re, words_im, 0, -1, 42, THR_SSS, 2)
        self.assertEqual(track["second_nid1"], 77)
        self.assertEqual(track["second_metric"], sss.ratio(int(track["power"][77]) << 10, track["energy"]))
        self.assertEqual((track["second_power"], track["second_energy"]), (0, 0))
        failed = sss.sss_detect(words_re, words_im, 0, -1, -1, 0xFFFF, 2)
        self.assertEqual(failed["fail"], 1)
        self.assertEqual((failed["second_power"], failed["second_energy"]), (0, 0))

    def test_float_follows_the_cancellation(self):
        rng = np.random.default_rng(60)
        res, _ = same_nid2_pair(rng, 231, 42, 20, snr_db=None)
        words_re, words_im = synth.rebuf_words(res, 0)
        estimate = np.asarray(py3gpp.nrPSS(0)) * res[:, 0, 56:183]
        for exclude in (-1, 77):
            fixed = sss.sss_detect(words_re, words_im, 0, exclude, -1, THR_SSS, 2)
            ideal = sss.sss_detect_float(res[:, 2, 56:183], estimate, 0, exclude)
            self.assertEqual((fixed["nid"], fixed["second_nid1"]), (ideal["nid"], ideal["second_nid1"]))
            for key in ("sss_metric", "second_metric"):
                self.assertLess(abs(10 * np.log10(fixed[key] / ideal[key])), 0.5, (exclude, key))


if __name__ == "__main__":
    unittest.main()
