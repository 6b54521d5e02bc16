"""Beat files: one hex line per beat, antenna 1 in the upper 64 bits."""

import numpy as np

_HEX = np.full(256, -1, dtype=np.int64)
for _value, _char in enumerate("0123456789abcdef"):
    _HEX[ord(_char)] = _value
    _HEX[ord(_char.upper())] = _value


def read(path, antennas):
    """Samples as int64 [antenna, 2 x beats, 2] (I, Q) from a beat file."""
    with open(path, "rb") as handle:
        lines = handle.read().split()
    if not lines:
        return np.zeros((antennas, 0, 2), dtype=np.int64)
    width = len(lines[0])
    if width not in (16, 32) or any(len(line) != width for line in lines):
        raise ValueError(f"{path}: beat lines must all be 16 or 32 hex digits")
    digits = _HEX[np.frombuffer(b"".join(lines), dtype=np.uint8).reshape(len(lines), width)]
    if np.any(digits < 0):
        raise ValueError(f"{path}: a beat line holds a character that is not hex")
    lanes = width // 16
    out = np.zeros((antennas, 2 * len(lines), 2), dtype=np.int64)
    for antenna in range(antennas):
        lane = lanes - 1 - antenna
        if lane < 0:
            continue
        group = digits[:, 16 * lane:16 * lane + 16]
        # 16 hex digits: later sample (Q, I) then earlier sample (Q, I)
        fields = group.reshape(len(lines), 4, 4)
        values = (fields[..., 0] << 12) | (fields[..., 1] << 8) | (fields[..., 2] << 4) | fields[..., 3]
        values = np.where(values >= 32768, values - 65536, values)
        out[antenna, 1::2, 1] = values[:, 0]
        out[antenna, 1::2, 0] = values[:, 1]
        out[antenna, 0::2, 1] = values[:, 2]
        out[antenna, 0::2, 0] = values[:, 3]
    return out
