"""SS/PBCH block resource grid (TS 38.211 7.4.3.1)."""

import numpy as np
import py3gpp

SUBCARRIERS = 240
SYMBOLS = 4
PBCH_BITS = 864


def qpsk(bits):
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, 2)
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)


def pbch_indices(nid):
    """PBCH data REs as linear indices (subcarrier + 240 x symbol) in PBCH RE order."""
    return np.asarray(py3gpp.nrPBCHIndices(nid), dtype=np.int64)


def ssb_grid(nid, ibar, pbch_bits):
    """The 240 x 4 grid of one SSB, every RE at unit power."""
    if len(pbch_bits) != PBCH_BITS:
        raise ValueError("PBCH payload must be 864 bits")
    grid = np.zeros(SUBCARRIERS * SYMBOLS, dtype=complex)
    grid[np.asarray(py3gpp.nrPSSIndices())] = py3gpp.nrPSS(nid)
    grid[np.asarray(py3gpp.nrSSSIndices())] = py3gpp.nrSSS(nid)
    grid[np.asarray(py3gpp.nrPBCHDMRSIndices(nid))] = py3gpp.nrPBCHDMRS(nid, ibar)
    grid[pbch_indices(nid)] = qpsk(pbch_bits)
    return grid.reshape(SYMBOLS, SUBCARRIERS)
