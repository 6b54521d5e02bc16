"""PSS, SSS and PBCH DMRS sequences written out from their definitions."""

import functools

import numpy as np

PSS_LEN = 127
GOLD_NC = 1600


def _m_sequence(taps, initial, length=PSS_LEN):
    x = list(initial) + [0] * (length - len(initial))
    for i in range(length - 7):
        x[i + 7] = sum(x[i + t] for t in taps) % 2
    return np.array(x, dtype=np.int64)


PSS_X = _m_sequence((4, 0), (0, 1, 1, 0, 1, 1, 1))
SSS_X0 = _m_sequence((4, 0), (1, 0, 0, 0, 0, 0, 0))
SSS_X1 = _m_sequence((1, 0), (1, 0, 0, 0, 0, 0, 0))


def pss(nid2):
    """d_PSS(n) as +-1 for N_ID2 (0 to 2)."""
    n = np.arange(PSS_LEN)
    return 1 - 2 * PSS_X[(n + 43 * int(nid2)) % PSS_LEN]


def sss(nid):
    """d_SSS(n) as +-1 for N_ID (0 to 1007)."""
    nid1, nid2 = divmod(int(nid), 3)
    m0 = 15 * (nid1 // 112) + 5 * nid2
    m1 = nid1 % 112
    n = np.arange(PSS_LEN)
    return (1 - 2 * SSS_X0[(n + m0) % PSS_LEN]) * (1 - 2 * SSS_X1[(n + m1) % PSS_LEN])


def gold(c_init, length):
    """Gold sequence c(0) to c(length - 1) of TS 38.211 5.2.1."""
    total = GOLD_NC + length
    step = 28
    size = 31 + ((total + step - 1) // step) * step
    x1 = np.zeros(size, dtype=np.int64)
    x2 = np.zeros(size, dtype=np.int64)
    x1[0] = 1
    x2[:31] = (int(c_init) >> np.arange(31)) & 1
    # 28 new values per step, since the nearest tap lies 28 places back
    for n in range(0, size - 31, step):
        x1[n + 31:n + 31 + step] = x1[n + 3:n + 3 + step] ^ x1[n:n + step]
        x2[n + 31:n + 31 + step] = (x2[n + 3:n + 3 + step] ^ x2[n + 2:n + 2 + step]
                                    ^ x2[n + 1:n + 1 + step] ^ x2[n:n + step])
    return x1[GOLD_NC:GOLD_NC + length] ^ x2[GOLD_NC:GOLD_NC + length]


def dmrs_c_init(nid, issb):
    return (1 << 11) * (issb + 1) * (int(nid) // 4 + 1) + (1 << 6) * (issb + 1) + int(nid) % 4


@functools.lru_cache(maxsize=1024)
def _dmrs_bits(nid, issb):
    bits = gold(dmrs_c_init(nid, issb), 288)
    bits.flags.writeable = False
    return bits


def dmrs_bits(nid, issb):
    """c(0) to c(287) of the PBCH DMRS of hypothesis i_SSB."""
    return _dmrs_bits(int(nid), int(issb)).copy()


def dmrs_symbols(nid, issb):
    """r(m) x sqrt(2) as integer pairs (re, im), m = 0 to 143."""
    c = _dmrs_bits(int(nid), int(issb))
    return 1 - 2 * c[0::2], 1 - 2 * c[1::2]
