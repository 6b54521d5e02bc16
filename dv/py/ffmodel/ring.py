"""Capture ring at transaction level: blocks, bad flags and the contents of a window."""

import numpy as np

BLOCK = 256
BLOCKS = 16
WORD = 8


def block_flags(index, bad):
    """Blocks written by a presented sample sequence and whether each is bad.

    index: SSB-rate indices in arrival order; bad: their bad flags.
    Returns a dict block -> bad.
    """
    index = np.asarray(index, dtype=np.int64)
    bad = np.asarray(bad, dtype=bool)
    flags = {}
    if index.size == 0:
        return flags
    blocks = index >> 8
    for block in np.unique(blocks):
        members = np.flatnonzero(blocks == block)
        values = index[members]
        is_bad = bool(bad[members].any())
        # the first received sample is not the block's first sample
        is_bad |= int(values[0]) % BLOCK != 0
        # a gap inside the block, or received samples stop before its end
        is_bad |= bool(np.any(np.diff(values) != 1))
        following = members[-1] + 1
        if int(values[-1]) % BLOCK != BLOCK - 1 and following < index.size:
            is_bad = True
        flags[int(block)] = is_bad
    return flags


def window(index, exps, bad, mantissa, window_first, window_last):
    """The samples of one window as the readers see them.

    mantissa: [antenna, 2, n] aligned with index. Returns a dict with ``status``
    (complete, dropped or incomplete), ``first`` (the first index, at the start
    of the window's first block), ``re``, ``im`` and ``exp``.
    """
    index = np.asarray(index, dtype=np.int64)
    flags = block_flags(index, bad)
    first_block = window_first >> 8
    last_block = window_last >> 8
    if index.size == 0 or index[-1] < window_last:
        return {"status": "incomplete"}
    covered = range(first_block, last_block + 1)
    if any(flags.get(block, True) for block in covered):
        return {"status": "dropped"}
    low = int(np.searchsorted(index, first_block * BLOCK))
    high = int(np.searchsorted(index, window_last, side="right"))
    return {
        "status": "complete",
        "first": int(index[low]),
        "re": mantissa[:, 0, low:high],
        "im": mantissa[:, 1, low:high],
        "exp": np.asarray(exps)[low:high],
    }

