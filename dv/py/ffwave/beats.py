"""AXI4-Stream beat files: one hex line per beat, antenna 0 in the low 64 bits."""

import numpy as np

SAMPLES_PER_BEAT = 2


def pack(quantized):
    """Pack int16 samples [antenna][sample][I, Q] into 64-bit words [antenna][beat]."""
    raw = quantized.astype(np.int64) & 0xFFFF
    words32 = raw[..., 0] | (raw[..., 1] << 16)
    pairs = words32.reshape(words32.shape[0], -1, SAMPLES_PER_BEAT)
    return (pairs[..., 0] | (pairs[..., 1] << 32)).astype(np.uint64)


def unpack(words):
    """Inverse of pack."""
    words = np.asarray(words, dtype=np.uint64)
    low = (words & np.uint64(0xFFFFFFFF)).astype(np.int64)
    high = (words >> np.uint64(32)).astype(np.int64)
    samples32 = np.stack((low, high), axis=-1).reshape(words.shape[0], -1)
    i = (samples32 & 0xFFFF).astype(np.uint16).view(np.int16)
    q = (samples32 >> 16).astype(np.uint16).view(np.int16)
    return np.stack((i, q), axis=-1)


def write(path, quantized):
    words = pack(quantized)
    with open(path, "w", encoding="ascii") as handle:
        if words.shape[0] == 1:
            handle.writelines(f"{w:016x}\n" for w in words[0].tolist())
        else:
            handle.writelines(
                f"{high:016x}{low:016x}\n"
                for low, high in zip(words[0].tolist(), words[1].tolist())
            )
    return words.shape[1]


def read(path, antennas):
    lines = open(path, encoding="ascii").read().split()
    values = [int(line, 16) for line in lines]
    words = np.array(
        [[(v >> (64 * a)) & 0xFFFFFFFFFFFFFFFF for v in values] for a in range(antennas)],
        dtype=np.uint64,
    )
    return unpack(words)
