#!/usr/bin/env python3
"""Write the measurement engine unit-test sequence with its expected outputs."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))
from ffmodel.meas import MeasTable  # noqa: E402

HALF_FRAME_120 = 5 * 256 * 120  # SSB-rate samples in 5 ms at 120 kHz
SCS_CODE = {15: 0, 30: 1, 120: 3, 240: 4}
LMAX_CODE = {4: 0, 8: 1, 64: 2}


def power_fields(rng, rsrp_db, sinr_db):
    """Result fields of the DMRS detector for a wanted per-RE power and SINR."""
    noise = int(rng.integers(2**20, 2**22))
    signal = int(noise * 10 ** (sinr_db / 10))
    re_exp = int(rng.integers(6, 14))
    power_exp = int(rng.integers(10, 40))
    return {"signal_power": min(signal, 2**32 - 1), "noise_power": noise, "power_exp": power_exp,
            "re_exp": re_exp, "rssi_energy": int(rng.integers(2**24, 2**31)),
            "rssi_exp": int(rng.integers(0, 8))}


def ssb(rng, nid, issb, timing, index_known=0, ssb_index=0, rsrp_db=-60, sinr_db=5, kill=0, hold=0,
        hold_other=0):
    """One SSB. hold is the number of cycles its slot is held after acceptance, and a kill with a
    hold comes in the cycle in which the hold falls. hold_other holds another slot throughout."""
    # the testbench sets the timebase just after the timing, so the extended timing is the timing
    out = {"nid": nid, "issb": issb, "fine_timing": timing % 2**32, "extended_timing": timing,
           "index_known": index_known, "ssb_index": ssb_index, "kill": kill, "hold": hold,
           "hold_other": hold_other}
    out.update(power_fields(rng, rsrp_db, sinr_db))
    return out


def sequence(rng):
    """(job, ssb) pairs."""
    out = []
    fr2 = {"scs": 120, "lmax": 64, "period_ms": 20}
    # two beams of one cell, SSB 0 and SSB 8, so both report i_SSB 0
    start = 123457
    beam_offset = 8 * 4 * 274 * 2  # eight SSB pairs later in the burst
    period = 4 * HALF_FRAME_120
    for burst in range(6):
        jitter = int(rng.integers(-3, 4))
        out.append((fr2, ssb(rng, 501, 0, start + burst * period + jitter, sinr_db=12)))
        out.append((fr2, ssb(rng, 501, 0, start + beam_offset + burst * period - jitter, sinr_db=0)))
    # a killed SSB leaves the table alone
    out.append((fr2, ssb(rng, 501, 0, start + 6 * period, kill=1)))
    out.append((fr2, ssb(rng, 501, 0, start + 6 * period + 1, sinr_db=12)))
    # held for its duplicate decision: released, then killed while held, then the next SSB of the
    # beam, and a hold on another slot, which has no effect
    out.append((fr2, ssb(rng, 501, 0, start + 7 * period - 2, sinr_db=6, hold=60)))
    out.append((fr2, ssb(rng, 501, 0, start + 8 * period + 2, sinr_db=20, hold=45, kill=1)))
    out.append((fr2, ssb(rng, 501, 0, start + 8 * period + 3, sinr_db=9)))
    out.append((fr2, ssb(rng, 501, 0, start + beam_offset + 8 * period, sinr_db=3, hold_other=1)))
    # tracking keys by the full index
    track = {"scs": 120, "lmax": 64, "period_ms": 20}
    for burst in range(3):
        out.append((track, ssb(rng, 77, 0, 5000 + burst * period, 1, 0)))
        out.append((track, ssb(rng, 77, 0, 9000 + burst * period, 1, 8)))
    # L_max 4 and 8 key by the detected index, zero powers saturate
    fr1 = {"scs": 30, "lmax": 8, "period_ms": 20}
    out.append((fr1, ssb(rng, 12, 5, 1000)))
    zero = ssb(rng, 12, 5, 2000)
    zero["signal_power"] = 0
    out.append((fr1, zero))
    quiet = ssb(rng, 12, 5, 3000)
    quiet["noise_power"] = 0
    out.append((fr1, quiet))
    lmax4 = {"scs": 15, "lmax": 4, "period_ms": 5}
    out.append((lmax4, ssb(rng, 13, 6, 1000)))
    out.append((lmax4, ssb(rng, 13, 2, 2000)))
    # more cells than entries, so the oldest are replaced and 501 starts again
    for nid in range(600, 670):
        out.append((fr1, ssb(rng, nid, 1, nid)))
    out.append((fr2, ssb(rng, 501, 0, start + 10 * period)))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--antennas", type=int, default=2)
    parser.add_argument("--seed", type=int, default=31)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    table = MeasTable(args.antennas)
    lines = []
    items = sequence(rng)
    for job, item in items:
        period_code = {5: 0, 10: 1, 20: 2, 40: 3, 80: 4, 160: 5}[job["period_ms"]]
        jobkey = {"lmax": job["lmax"], "scs_code": SCS_CODE[job["scs"]], "period_code": period_code,
                  "dec_stages": 0}
        rsrp, rssi, sinr, count = table.update(item, jobkey, commit=not item["kill"])
        lines.append(" ".join(str(v) for v in (
            SCS_CODE[job["scs"]], LMAX_CODE[job["lmax"]], period_code, item["nid"], item["issb"],
            item["fine_timing"], item["index_known"], item["ssb_index"], item["signal_power"],
            item["noise_power"], item["power_exp"], item["re_exp"], item["rssi_energy"],
            item["rssi_exp"], item["kill"], rsrp, rssi, sinr, count, item["hold"],
            item["hold_other"])))
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(items)}\n")
        handle.write("\n".join(lines) + "\n")
    beams = [line.split()[-4:] for line in lines[:12]]
    print("first bursts of the two beams (rsrp rssi sinr count):", beams[:4])


if __name__ == "__main__":
    main()
