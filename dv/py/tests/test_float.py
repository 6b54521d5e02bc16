import unittest

import numpy as np

import synth
from ffmodel import chain, meas
from ffmodel.block import measurement_input

MAX_LOSS_DB = 0.5
MAX_ESTIMATE_ERROR = 0.02


def db(value):
    return 10.0 * np.log10(value)


class FloatAgreementTest(unittest.TestCase):
    def test_clean_ssb(self):
        rng = np.random.default_rng(61)
        settings = chain.Settings(antennas=2)
        for trial in range(8):
            snr_db = 30.0 if trial % 2 else 10.0
            bits = rng.integers(0, 2, 864)
            nid = int(rng.integers(0, 1008))
            ibar = int(rng.integers(0, 8))
            gains = 200.0 * np.exp(2j * np.pi * rng.uniform(size=2))
            x = synth.stream(nid, ibar, bits, 2, gains, cfo_sc=rng.uniform(-0.2, 0.2),
                             noise=200.0**2 * 10 ** (-snr_db / 10), rng=rng)
            x_re, x_im, exps = synth.quantize(x, 2)
            cand = chain.Candidate(coarse_timing=1024 + int(rng.integers(-4, 5)), nid2=nid % 3)
            fixed = chain.process(x_re, x_im, exps, 0, cand, settings)
            ideal = chain.process_float(x, 0, cand, settings)

            self.assertEqual(fixed["end"], chain.END_REPORTED)
            self.assertEqual(ideal["end"], chain.END_REPORTED)
            self.assertEqual(fixed["sync"]["fine_timing"], ideal["sync"]["fine_timing"])
            self.assertEqual(fixed["sss"]["nid"], ideal["sss"]["nid"])
            self.assertEqual(fixed["dmrs"]["issb"], ideal["dmrs"]["issb"])
            for unit, key in (("sync", "pss_quality"), ("sss", "sss_metric"), ("dmrs", "dmrs_metric")):
                loss = db(ideal[unit][key]) - db(fixed[unit][key])
                self.assertLess(abs(loss), MAX_LOSS_DB, (trial, key, loss))
            self.assertLessEqual(abs(fixed["demod"]["pss_metric"] - ideal["demod"]["pss_metric"]), 1.0)
            total_fixed = fixed["sync"]["cfo"] + fixed["dmrs"]["residual_cfo"]
            total_ideal = ideal["sync"]["cfo"] + ideal["dmrs"]["residual_cfo"]
            self.assertLess(abs(total_fixed - total_ideal), 3.0)
            # the estimate at the RE scale, H x 2^(re_exp - sigma), against the unrounded one
            estimate = ((fixed["dmrs"]["h_re"] + 1j * fixed["dmrs"]["h_im"])
                        * 2.0 ** (fixed["demod"]["re_exp"] - fixed["dmrs"]["sigma"]))
            spread = np.mean(np.abs(estimate - ideal["dmrs"]["h"]) ** 2) / np.mean(np.abs(ideal["dmrs"]["h"]) ** 2)
            self.assertLess(np.sqrt(spread), MAX_ESTIMATE_ERROR, trial)
            soft_fixed = fixed["dmrs"]["soft"]
            soft_ideal = np.clip(ideal["dmrs"]["soft"], -31, 31)
            self.assertGreater(np.corrcoef(soft_fixed, soft_ideal)[0, 1], 0.99)
            self.assertGreater(np.mean(np.sign(soft_fixed) == np.sign(soft_ideal)), 0.97)
            # at 30 dB the quantization noise of the fixed-point path shows in the SINR
            levels = meas.instant(measurement_input(cand, fixed), 2)
            for value, key in zip(levels, ("rsrp", "rssi", "sinr")):
                if key != "sinr" or snr_db < 20:
                    self.assertLess(abs(value - ideal["meas"][key]) / 256.0, MAX_LOSS_DB, (trial, key))


if __name__ == "__main__":
    unittest.main()
