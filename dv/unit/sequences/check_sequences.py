#!/usr/bin/env python3
"""Compare the dumped RTL sequences with py3gpp nrSSS and nrPBCHDMRS.

A full nrPBCHDMRS call takes tens of milliseconds, too long for 8,064
sequences, so every sequence is formed from py3gpp's own m-sequence
generator by linearity in c_init, and a fixed sample of cells is also
compared with nrPBCHDMRS itself.
"""

import sys

import numpy as np
import py3gpp
from py3gpp.helper import _calc_m_seq
from py3gpp.nrPBCHDMRS import nrPBCHDMRScinit

SYM3_FIRST = 168
NC = 1600
LENGTH = 288
SAMPLED = 96


class Prbs:
    """c(n) of TS 38.211 5.2.1 as x1 plus the x2 of each set bit of c_init."""

    def __init__(self):
        unit = [1] + [0] * 30
        self.x1 = _calc_m_seq(31, unit, [0, 3], NC + LENGTH)[NC:]
        self.basis = []
        for bit in range(31):
            start = [1 if b == bit else 0 for b in range(31)]
            self.basis.append(_calc_m_seq(31, start, [0, 1, 2, 3], NC + LENGTH)[NC:])

    def bits(self, cinit):
        out = self.x1.copy()
        for bit in range(31):
            if (cinit >> bit) & 1:
                out = out ^ self.basis[bit]
        return out.astype(int)


def dmrs_bits(nid, issb):
    ref = np.asarray(py3gpp.nrPBCHDMRS(nid, issb))
    out = np.empty(LENGTH, dtype=int)
    out[0::2] = (ref.real < 0).astype(int)
    out[1::2] = (ref.imag < 0).astype(int)
    return out


def main():
    path = sys.argv[1]
    sss_seen = set()
    dmrs_seen = set()
    errors = 0
    prbs = Prbs()
    rng = np.random.default_rng(5)
    sampled = {(int(rng.integers(0, 1008)), int(rng.integers(0, 8))) for _ in range(SAMPLED)}
    direct = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "sss":
                nid = int(fields[1])
                rtl = 1 - 2 * np.array([int(c) for c in fields[2]])
                ref = np.asarray(py3gpp.nrSSS(nid)).astype(int)
                if len(rtl) != 127 or not np.array_equal(rtl, ref):
                    errors += 1
                    print(f"SSS mismatch for N_ID {nid}")
                sss_seen.add(nid)
            elif fields[0] == "dmrs":
                nid, issb = int(fields[1]), int(fields[2])
                bits = np.array([int(c) for c in fields[3]])
                tail = np.array([int(c) for c in fields[4]])
                ref_bits = prbs.bits(nrPBCHDMRScinit(issb, nid))
                if (nid, issb) in sampled:
                    direct += 1
                    if not np.array_equal(dmrs_bits(nid, issb), ref_bits):
                        errors += 1
                        print(f"reference by linearity differs from nrPBCHDMRS at {nid}, {issb}")
                if len(bits) != 288 or not np.array_equal(bits, ref_bits):
                    errors += 1
                    print(f"DMRS mismatch for N_ID {nid}, i_SSB {issb}")
                if not np.array_equal(tail, ref_bits[SYM3_FIRST:]):
                    errors += 1
                    print(f"DMRS symbol-3 start mismatch for N_ID {nid}, i_SSB {issb}")
                dmrs_seen.add((nid, issb))
            else:
                errors += 1
                print(f"unparsed line: {line.strip()[:40]}")
    if len(sss_seen) != 1008:
        errors += 1
        print(f"only {len(sss_seen)} SSS sequences dumped")
    if len(dmrs_seen) != 1008 * 8:
        errors += 1
        print(f"only {len(dmrs_seen)} DMRS sequences dumped")
    if direct != len(sampled):
        errors += 1
        print("sampled cells missing from the dump")
    print(f"{len(sss_seen)} SSS and {len(dmrs_seen)} DMRS sequences compared, "
          f"{direct} of them also with nrPBCHDMRS directly")
    print("TEST PASSED" if errors == 0 else f"TEST FAILED {errors} mismatches")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
