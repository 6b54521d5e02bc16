"""Expected ingress output, written from the ingress section of the microarchitecture specification.

This stands in for the bit-accurate reference model until that model offers the same
function; it is never derived from the RTL.
"""

import math

import numpy as np

HALFBAND = {
    "long": [20799, -6769, 3870, -2570, 1810, -1306, 946, -680, 480, -330, 218, -137, 80, -54],
    "mid": [19965, -4636, 1263, -213],
    "short": [18639, -2269],
}
CHAIN_MAX = (1 << 17) - 1
CHAIN_MIN = -(1 << 17)
QUARTER = [int(math.floor(32767 * math.cos(2 * math.pi * i / 1024) + 0.5)) for i in range(257)]


def stage_set(position):
    if position == 1:
        return "long"
    if position == 2:
        return "mid"
    return "short"


def group_delay(dec_stages):
    delay = 0
    for position in range(1, dec_stages + 1):
        taps = len(HALFBAND[stage_set(position)])
        delay += (2 * taps - 1) << (dec_stages - position)
    return delay


def warmup_samples(dec_stages):
    return (256 << dec_stages) + 2 * group_delay(dec_stages)


def nco(value, index, step):
    phase = ((step & 0xFFFFFFFF) * (index & 0xFFFFFFFF)) & 0xFFFFFFFF
    k = phase >> 22
    quadrant, r = k >> 8, k & 255
    qa, qb = QUARTER[r], QUARTER[256 - r]
    cos, sin = [(qa, qb), (-qb, qa), (-qa, -qb), (qb, -qa)][quadrant]
    out = []
    for xr, xi in value:
        out.append(((xr * cos - xi * sin + (1 << 14)) >> 15, (xr * sin + xi * cos + (1 << 14)) >> 15))
    return out


class Halfband:
    """One stage as the specification describes it: it combines the most recent samples received."""

    def __init__(self, coefs):
        self.coefs = coefs
        self.taps = len(coefs)
        self.kept = []
        self.other = []

    def push(self, value, keep):
        """Returns (produced, value); the value is None while it depends on samples never received."""
        if not keep:
            self.other.insert(0, value)
            del self.other[self.taps:]
            return False, None
        self.kept.insert(0, value)
        del self.kept[2 * self.taps:]
        taps = self.taps
        if len(self.kept) < 2 * taps or len(self.other) < taps:
            return True, None
        if any(v is None for v in self.kept) or any(v is None for v in self.other[:taps]):
            return True, None
        center = self.other[taps - 1]
        out = []
        for ant in range(len(value)):
            result = []
            for part in range(2):
                acc = center[ant][part] << 15
                for i, coef in enumerate(self.coefs):
                    acc += coef * (self.kept[taps - 1 - i][ant][part] + self.kept[taps + i][ant][part])
                result.append(min(max((acc + (1 << 15)) >> 16, CHAIN_MIN), CHAIN_MAX))
            out.append(tuple(result))
        return True, out


def bit_length(value):
    return int(value).bit_length()


def choose_exp(peak, headroom, floor):
    exp = min(15, max(0, bit_length(peak) + headroom - 9))
    return max(exp, floor)


def scale(value, exp):
    """Mantissas and the number of antennas whose I or Q was clamped."""
    mantissa = []
    saturated = 0
    for xr, xi in value:
        pair = []
        clamped_any = False
        for part in (xr, xi):
            rounded = (((2 * part) >> exp) + 1) >> 1
            clamped = min(max(rounded, -512), 511)
            clamped_any |= clamped != rounded
            pair.append(clamped)
        saturated += clamped_any
        mantissa.append(tuple(pair))
    return mantissa, saturated


def ingress(samples, first_index, dec_stages, nco_step, exp_floor, headroom, num_ant,
            received=None, start=None):
    """samples: int array [num_ant, 2B, 2]; returns the presented SSB-rate and search-rate samples."""
    samples = np.asarray(samples, dtype=np.int64)
    beats = samples.shape[1] // 2
    if received is None:
        received = [True] * beats
    if start is None:
        start = [False] * beats
        for beat in range(beats):
            if received[beat]:
                start[beat] = True
                break
    dec = dec_stages
    span = 2 * group_delay(dec)

    # received input samples with their run start and start flags
    stream = []
    run_start = None
    previous = None
    for beat in range(beats):
        if not received[beat]:
            continue
        for half in range(2):
            index = first_index + 2 * beat + half
            is_start = bool(start[beat]) and half == 0
            if is_start or previous is None or index != previous + 1:
                run_start = index
            value = [tuple(int(v) for v in samples[ant, 2 * beat + half]) for ant in range(num_ant)]
            stream.append((index, value, is_start, run_start))
            previous = index

    # NCO and chain values
    stages = {p: Halfband(HALFBAND[stage_set(p)]) for p in range(1, dec + 1)}
    produced = []
    last_start = None
    for index, value, is_start, first_clean in stream:
        if is_start:
            last_start = index
        value = nco(value, index, nco_step)
        made = True
        for position in range(dec, 0, -1):
            keep = ((index >> (dec - position)) & 1) == 0
            made, value = stages[position].push(value, keep)
            if not made:
                break
        if made:
            produced.append((index, value, first_clean, last_start))

    # validity flags from the closed-form rule
    flagged = []
    previous_index = None
    for index, value, first_clean, last_start_index in produced:
        n = index >> dec
        dirty = index - span < first_clean
        fresh = previous_index is None or first_clean > previous_index
        started = last_start_index is not None and (previous_index is None or last_start_index > previous_index)
        flagged.append((n, value, dirty, fresh, started))
        previous_index = index

    # block floating point
    mode, block, peak, exp = "warm", None, 0, 0
    ssb = []
    presented = {}
    saturated_total = 0
    for n, value, dirty, fresh, started in flagged:
        measure = 0 if value is None else max(abs(part) for pair in value for part in pair)
        b = n >> 8
        if started:
            mode = "warm"
        emit = False
        if mode == "emit":
            emit = True
            if b != block:
                exp = choose_exp(peak, headroom, exp_floor)
                block, peak = b, measure
            else:
                peak = max(peak, measure)
        elif mode == "measure" and not dirty and not fresh:
            if b == block:
                peak = max(peak, measure)
            else:
                exp = choose_exp(peak, headroom, exp_floor)
                mode, block, peak, emit = "emit", b, measure, True
        elif not dirty and n % 256 == 0:
            mode, block, peak = "measure", b, measure
        else:
            mode = "warm"
        if emit:
            if value is None:
                raise ValueError(f"sample {n} presented before the chain holds known samples")
            mantissa, saturated = scale(value, exp)
            saturated_total += saturated
            ssb.append((n & 0xFFFFFFFF, exp, dirty or fresh, mantissa))
            presented[n] = exp

    # search stage on every produced SSB-rate sample
    search_stage = Halfband(HALFBAND["long"])
    search = []
    for n, value, _dirty, _fresh, _started in flagged:
        made, out = search_stage.push(value, n % 2 == 0)
        if not made or n not in presented:
            continue
        if out is None:
            raise ValueError(f"search sample {n // 2} presented before its stage holds known samples")
        mantissa, saturated = scale(out, presented[n])
        saturated_total += saturated
        search.append(((n >> 1) & 0xFFFFFFFF, presented[n], mantissa))

    return {"ssb": ssb, "search": search, "saturated": saturated_total}
