import math
import unittest

import numpy as np

import synth
from ffmodel import chain, meas
from ffmodel.block import measurement_input

TRACKED_JOB = {"lmax": 64, "scs_code": 3, "period_code": 2, "dec_stages": 0}


def ssb_fields(nid=5, issb=0, timing=1000, known=True, index=0, signal=1 << 20, noise=1 << 16, extended=None):
    extended = timing if extended is None else extended
    return {"nid": nid, "issb": issb, "fine_timing": extended & 0xFFFF_FFFF, "extended_timing": extended,
            "index_known": known, "ssb_index": index,
            "signal_power": signal, "noise_power": noise, "power_exp": 20, "re_exp": 10,
            "rssi_energy": 1 << 28, "rssi_exp": 6}


class MeasTest(unittest.TestCase):
    def test_logarithm_values(self):
        self.assertEqual(meas.db(1, 0), meas.LOG_TABLE[0])
        self.assertEqual(meas.db(2, 0) - meas.db(1, 0), (197283 + 128) >> 8)
        self.assertEqual(meas.LOG_TABLE[255], round(2560 * math.log10(1 + 255.5 / 256)))
        for x in (3, 1000, 123456789, (1 << 40) + 12345):
            self.assertLess(abs(meas.db(x, -5) - 2560 * math.log10(x * 2.0**-5)), 3.2)

    def test_zero_powers(self):
        rsrp, rssi, sinr = meas.instant(dict(ssb_fields(), signal_power=0, rssi_energy=0), 1)
        self.assertEqual((rsrp, rssi, sinr), (-32768, -32768, -32768))
        self.assertEqual(meas.instant(dict(ssb_fields(), noise_power=0), 2)[2], 32767)

    def test_sinr_and_offsets(self):
        one = meas.instant(ssb_fields(), 1)
        two = meas.instant(ssb_fields(), 2)
        self.assertEqual(one[2], meas.db(1 << 20, 0) - meas.db(1 << 16, 0))
        self.assertEqual(one[0] - two[0], 7635 - 6864)
        self.assertEqual(one[1] - two[1], 771)

    def test_average_steps(self):
        table = meas.MeasTable(1)
        entry_values = []
        for noise_bits in (16, 14, 18, 12, 16, 15, 17):
            out = table.update(ssb_fields(noise=1 << noise_bits), TRACKED_JOB)
            entry_values.append(out)
        sinrs = [meas.db(1 << 20, 0) - meas.db(1 << b, 0) for b in (16, 14, 18, 12, 16, 15, 17)]
        average = sinrs[0]
        for number, x in enumerate(sinrs[1:], start=1):
            k = 1 if number == 1 else 2 if number <= 3 else 3
            average = average + ((x - average) >> k)
            self.assertEqual(entry_values[number][2], average)

    def test_count_saturates(self):
        table = meas.MeasTable(2)
        for _ in range(300):
            out = table.update(ssb_fields(), TRACKED_JOB)
        self.assertEqual(out[3], 255)

    def test_keys_and_replacement(self):
        table = meas.MeasTable(1)
        self.assertEqual(table.update(ssb_fields(index=3), TRACKED_JOB)[3], 1)
        self.assertEqual(table.update(ssb_fields(index=3), TRACKED_JOB)[3], 2)
        self.assertEqual(table.update(ssb_fields(index=11), TRACKED_JOB)[3], 1)
        self.assertEqual(table.update(ssb_fields(nid=6, index=3), TRACKED_JOB)[3], 1)
        for nid in range(100, 162):
            table.update(ssb_fields(nid=nid), TRACKED_JOB)
        # 64 entries written after the first one, which is now replaced
        self.assertEqual(table.update(ssb_fields(index=3), TRACKED_JOB)[3], 1)

    def test_uncommitted_update(self):
        table = meas.MeasTable(1)
        table.update(ssb_fields(), TRACKED_JOB, commit=False)
        self.assertEqual(table.update(ssb_fields(), TRACKED_JOB)[3], 1)

    def test_phase_key(self):
        job = {"lmax": 64, "scs_code": 3, "period_code": 2, "dec_stages": 0}
        period, phase = meas.timing_phase(5 * 75 * (1 << 13) + 777, 3, 2)
        self.assertEqual((period, phase), (75 << 13, 777))
        table = meas.MeasTable(1)
        base = 3 * period + 1000
        self.assertEqual(table.update(ssb_fields(known=False, issb=2, timing=base), job)[3], 1)
        self.assertEqual(table.update(ssb_fields(known=False, issb=2, timing=base + period + 64), job)[3], 2)
        self.assertEqual(table.update(ssb_fields(known=False, issb=2, timing=base + 2 * period - 65), job)[3], 1)
        self.assertEqual(table.update(ssb_fields(known=False, issb=3, timing=base), job)[3], 1)
        self.assertEqual(table.update(ssb_fields(known=False, issb=2, timing=base + 40), dict(job, lmax=8))[3], 1)

    def test_phase_wraps_around_the_period(self):
        period, _ = meas.timing_phase(0, 0, 0)
        table = meas.MeasTable(1)
        job = {"lmax": 64, "scs_code": 0, "period_code": 0, "dec_stages": 0}
        table.update(ssb_fields(known=False, timing=period - 10), job)
        self.assertEqual(table.update(ssb_fields(known=False, timing=2 * period + 20), job)[3], 2)

    def test_phase_across_the_index_wrap(self):
        # 120 kHz, 20 ms: 2^32 is not a multiple of the period, so the phase jumps at the wrap
        job = {"lmax": 64, "scs_code": 3, "period_code": 2, "dec_stages": 0}
        period, _ = meas.timing_phase(0, 3, 2)
        self.assertEqual(meas.wrap_step(3, 2), (1 << 32) % period)
        table = meas.MeasTable(1)

        def count(nid, unwrapped):
            return table.update(ssb_fields(nid=nid, known=False, extended=unwrapped), job)[3]
        first = (1 << 32) - 2 * period + 500
        self.assertEqual([count(7, first + k * period) for k in range(4)], [1, 2, 3, 4])
        # an entry made after the wrap, then an SSB one period before it
        after = (1 << 32) + 3000
        self.assertEqual((count(8, after), count(8, after - period)), (1, 2))
        # across the wrap, 64 from a whole period matches and 65 does not
        self.assertEqual((count(9, after - 100 - period), count(9, after - 100 + 64)), (1, 2))
        self.assertEqual((count(10, after - 200 - period), count(10, after - 200 + 65)), (1, 1))

    def test_numerology_key(self):
        table = meas.MeasTable(1)
        job = dict(TRACKED_JOB, lmax=8)
        self.assertEqual(table.update(ssb_fields(index=2), job)[3], 1)
        # another subcarrier spacing, or the same one with another D, starts its own average
        self.assertEqual(table.update(ssb_fields(index=2), dict(job, scs_code=4))[3], 1)
        self.assertEqual(table.update(ssb_fields(index=2), dict(job, dec_stages=1))[3], 1)
        self.assertEqual(table.update(ssb_fields(index=2), job)[3], 2)
        self.assertEqual(table.update(ssb_fields(index=2), dict(job, scs_code=4))[3], 2)
        phase_job = dict(TRACKED_JOB)
        self.assertEqual(table.update(ssb_fields(known=False, issb=1), phase_job)[3], 1)
        self.assertEqual(table.update(ssb_fields(known=False, issb=1), dict(phase_job, dec_stages=2))[3], 1)

    def test_epoch_age(self):
        table = meas.MeasTable(1)

        def count(index, extended):
            return table.update(ssb_fields(index=index, extended=extended), TRACKED_JOB)[3]
        # less than 2^28 back always matches, 2^29 or more never
        base = 5 << 28
        self.assertEqual((count(1, base + (1 << 28) - 1), count(1, base + 2 * (1 << 28) - 2)), (1, 2))
        self.assertEqual((count(2, base), count(2, base + (1 << 29))), (1, 1))
        # between the two bounds the epoch boundaries decide
        self.assertEqual((count(3, base + (1 << 28) - 1), count(3, base + 2 * (1 << 28) + 10)), (1, 1))
        self.assertEqual((count(4, base), count(4, base + (1 << 28) + 100)), (1, 2))
        # the epoch wraps with the 48-bit timebase
        top = (1 << 48) - 100
        self.assertEqual((count(5, top), count(5, 100)), (1, 2))
        # a stop of 2^32 leaves the same fine timing, which the age rule keeps apart
        self.assertEqual((count(6, base + 4000), count(6, base + 4000 + (1 << 32))), (1, 1))

    def test_levels_of_a_known_ssb(self):
        rng = np.random.default_rng(81)
        bits = rng.integers(0, 2, 864)
        for antennas in (1, 2):
            amplitude = 150.0
            snr_db = 6.0
            noise = amplitude**2 * 10 ** (-snr_db / 10)
            x = synth.stream(77, 1, bits, antennas, amplitude * np.ones(antennas), noise=noise, rng=rng)
            x_re, x_im, exps = synth.quantize(x, 3)
            out = chain.process(x_re, x_im, exps, 0, chain.Candidate(coarse_timing=1024, nid2=77 % 3),
                                chain.Settings(antennas=antennas))
            self.assertEqual(out["end"], chain.END_REPORTED)
            fields = measurement_input(chain.Candidate(coarse_timing=1024), out)
            rsrp, rssi, sinr = meas.instant(fields, antennas)
            # synth scales an RE of unit power to amplitude^2 / 256 per sample at the ingress scale
            expected_rsrp = 10 * math.log10(amplitude**2 / 256 / 2**30)
            useful = x[:, np.r_[1024 - 4:1024 - 4 + 256, 1294:1550, 1568:1824, 1842:2098]]
            expected_rssi = 10 * math.log10(np.mean(np.abs(useful) ** 2) / 2**30)
            self.assertLess(abs(rsrp / 256 - expected_rsrp), 0.5, antennas)
            self.assertLess(abs(rssi / 256 - expected_rssi), 0.1, antennas)
            self.assertLess(abs(sinr / 256 - snr_db), 1.0, antennas)


if __name__ == "__main__":
    unittest.main()
