#!/usr/bin/env python3
"""Check the PSS spectra constant of the RTL against an FFT of py3gpp's nrPSS.

usage: check_spectra.py PACKAGE

The package is read as data only. The expected table is built here from
nrPSS with numpy's FFT, and the reference model's table must equal it too.
"""

import pathlib
import re
import sys

import numpy as np
import py3gpp

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

from ffmodel import pss  # noqa: E402

BINS = 256
HALF = 128
BANKS = 8
WORDS = 32
COMPONENT_BITS = 12
LARGEST = 1091
SUM_LIMIT = 1095
EVEN_BIN = 512
# subcarrier +63 carries no PSS, so its even bin is zero
EMPTY_BIN = 126
ENTRY = re.compile(r"10'd(\d+)\s*:\s*return\s*\{12'h([0-9a-fA-F]{3}),\s*12'h([0-9a-fA-F]{3})\};")


def component(text):
    value = int(text, 16)
    return value - (1 << COMPONENT_BITS) if value >> (COMPONENT_BITS - 1) else value


def read_package(path):
    """Table [3, 256, 2] from the case items of the package; key = {bank, nid2, word}."""
    table = np.zeros((3, BINS, 2), dtype=np.int64)
    seen = set()
    for line in pathlib.Path(path).read_text().splitlines():
        match = ENTRY.search(line)
        if not match:
            continue
        key = int(match.group(1))
        bank, nid2, word = key >> 7, (key >> 5) & 3, key & 31
        if nid2 > 2 or key in seen:
            raise SystemExit(f"TEST FAILED unexpected table key {key}")
        seen.add(key)
        k = BANKS * word + bank
        table[nid2, k, 0] = component(match.group(3))
        table[nid2, k, 1] = component(match.group(2))
    if len(seen) != 3 * BINS:
        raise SystemExit(f"TEST FAILED {len(seen)} table entries read, {3 * BINS} expected")
    return table


def expected_table():
    """fl(4 conj P_N[k]) with P_N the 256-point FFT of the zero-padded search-rate PSS."""
    table = np.zeros((3, BINS, 2), dtype=np.int64)
    for nid2 in range(3):
        d = np.asarray(py3gpp.nrPSS(nid2), dtype=float)
        grid = np.zeros(HALF, dtype=complex)
        # SSB subcarrier 56 + i lies 64 - i subcarriers below DC
        grid[(np.arange(d.size) - 64) % HALF] = d
        useful = HALF * np.fft.ifft(grid)
        spectrum = np.fft.fft(np.concatenate((useful, np.zeros(HALF))))
        table[nid2, :, 0] = np.floor(4.0 * spectrum.real + 0.5)
        table[nid2, :, 1] = np.floor(-4.0 * spectrum.imag + 0.5)
    return table


def main():
    stored = read_package(sys.argv[1])
    expected = expected_table()
    errors = 0
    wrong = np.argwhere(stored != expected)
    for nid2, k, part in wrong[:10]:
        print(f"N_ID2 {nid2} bin {k} {'im' if part else 're'}: stored {stored[nid2, k, part]}, "
              f"expected {expected[nid2, k, part]}")
    errors += len(wrong)
    print(f"{3 * BINS} stored bins against the FFT of nrPSS: {len(wrong)} components differ")
    model_wrong = int((pss.pss_spectra() != expected).sum())
    print(f"reference model table: {model_wrong} components differ")
    errors += model_wrong
    largest = int(np.abs(stored).max())
    total = int(np.abs(stored).sum(axis=-1).max())
    even = np.delete(stored[:, 0::2], EMPTY_BIN // 2, axis=1)
    print(f"largest component {largest}, largest |re| + |im| {total}")
    if largest != LARGEST or total != SUM_LIMIT:
        print(f"bounds differ from {LARGEST} and {SUM_LIMIT}")
        errors += 1
    if not (np.all(np.abs(even[..., 0]) == EVEN_BIN) and np.all(even[..., 1] == 0)
            and np.all(stored[:, EMPTY_BIN] == 0)):
        print(f"even bins are not +-{EVEN_BIN} with bin {EMPTY_BIN} at zero")
        errors += 1
    print("TEST PASSED" if errors == 0 else f"TEST FAILED {errors} errors")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
