"""Ingress: NCO, halfband decimation chain, search stage and block floating point."""

import numpy as np

from .common import as_int

BLOCK = 256

HALFBAND_LONG = (20799, -6769, 3870, -2570, 1810, -1306, 946, -680, 480, -330, 218, -137, 80, -54)
HALFBAND_MID = (19965, -4636, 1263, -213)
HALFBAND_SHORT = (18639, -2269)

GROUP_DELAY = (0, 27, 61, 125, 253, 509, 1021)
SEARCH_DELAY = 27

WARM, MEASURE, EMIT = 0, 1, 2


def coefficients(position):
    if position == 1:
        return HALFBAND_LONG
    if position == 2:
        return HALFBAND_MID
    return HALFBAND_SHORT


def group_delay(dec_stages):
    """G(D) in input samples."""
    return GROUP_DELAY[dec_stages]


def span(dec_stages):
    """S(D) = 2 G(D), the input span of one SSB-rate output."""
    return 2 * GROUP_DELAY[dec_stages]


def warmup_samples(dec_stages):
    """W(D) in input samples."""
    return BLOCK * (1 << dec_stages) + span(dec_stages)


def nco_table():
    i = np.arange(257)
    return np.floor(32767.0 * np.cos(2.0 * np.pi * i / 1024.0) + 0.5).astype(np.int64)


NCO_TABLE = nco_table()


def nco_cos_sin(index, nco_step):
    """Cosine and sine of the NCO phase at input indices (int64 array)."""
    step = np.uint64(int(nco_step) & 0xFFFF_FFFF)
    low = (as_int(index) & 0xFFFF_FFFF).astype(np.uint64)
    phase = (low * step) & np.uint64(0xFFFF_FFFF)
    k = (phase >> np.uint64(22)).astype(np.int64)
    quadrant = k >> 8
    r = k & 255
    a = NCO_TABLE[r]
    b = NCO_TABLE[256 - r]
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [a, -b, -a], b)
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [b, a, -b], -a)
    return c, s


def nco(x_re, x_im, index, nco_step):
    c, s = nco_cos_sin(index, nco_step)
    y_re = (x_re * c - x_im * s + (1 << 14)) >> 15
    y_im = (x_re * s + x_im * c + (1 << 14)) >> 15
    return y_re, y_im


def halfband(values, kept, taps):
    """One stage over a received sequence, rule of the gap section.

    values: int64 [..., M] in receive order; kept: bool [M].
    Returns (outputs [..., count(kept)], positions of the kept samples).
    Missing history before the first sample reads as zero.
    """
    k_count = len(taps)
    kept_positions = np.flatnonzero(kept)
    other_positions = np.flatnonzero(~kept)
    kept_values = values[..., kept_positions]
    other_values = values[..., other_positions]
    lead = values.shape[:-1]
    pad_kept = np.concatenate((np.zeros(lead + (2 * k_count,), dtype=np.int64), kept_values), axis=-1)
    pad_other = np.concatenate((np.zeros(lead + (k_count,), dtype=np.int64), other_values), axis=-1)
    t = np.arange(len(kept_positions)) + 2 * k_count
    others_before = np.searchsorted(other_positions, kept_positions) + k_count
    acc = (1 << 15) * pad_other[..., others_before - k_count]
    for i, h in enumerate(taps):
        acc = acc + h * (pad_kept[..., t - (k_count - 1 - i)] + pad_kept[..., t - (k_count + i)])
    out = np.clip((acc + (1 << 15)) >> 16, -(1 << 17), (1 << 17) - 1)
    return out, kept_positions


def block_exponent(peak, headroom, floor):
    return max(floor, min(15, max(0, int(peak).bit_length() + headroom - 9)))


# clip depths saturate here, the clamp kept at most 2^(1 - CLIP_MAX) of a component
CLIP_MAX = 7


def clip_depth(values, exps):
    """Clip depth of every component: min(7, bit length of u >> 9), u the rounded value in one's complement magnitude."""
    t = (2 * values) >> exps
    m = (t + 1) >> 1
    u = np.where(m < 0, -m - 1, m) >> 9
    depth = np.zeros(u.shape, dtype=np.int64)
    for bit in range(1, CLIP_MAX + 1):
        depth[u >= (1 << (bit - 1))] = bit
    return depth


def mantissa(values, exps):
    t = (2 * values) >> exps
    m = (t + 1) >> 1
    clamped = np.clip(m, -512, 511)
    return clamped, clamped != m


def _produce(samples, first_index, dec_stages, nco_step, received, start):
    """Chain output for every produced SSB-rate sample in receive order."""
    num_ant = samples.shape[0]
    beats = samples.shape[1] // 2
    beat_index = first_index + 2 * np.arange(beats, dtype=np.int64)
    got = np.flatnonzero(received)
    index = np.stack((beat_index[got], beat_index[got] + 1), axis=-1).reshape(-1)
    raw = as_int(samples).reshape(num_ant, beats, 2, 2)[:, got].reshape(num_ant, -1, 2)
    y_re, y_im = nco(raw[..., 0], raw[..., 1], index[None, :], nco_step)
    values = np.stack((y_re, y_im), axis=1)  # [ant, 2, M]
    positions = np.arange(index.size)
    for position in range(dec_stages, 0, -1):
        kept = ((index >> (dec_stages - position)) & 1) == 0
        values, chosen = halfband(values, kept, coefficients(position))
        index = index[chosen]
        positions = positions[chosen]
    return values, index >> dec_stages, positions, index


def _flags(ssb_index, input_index, positions, first_index, beats, dec_stages, received, start):
    """dirty, fresh and start flags of the produced samples."""
    total = 2 * beats
    missing = np.repeat(~received, 2)
    start_sample = np.zeros(total, dtype=bool)
    start_sample[2 * np.flatnonzero(start & received)] = True
    missing_prefix = np.concatenate(([0], np.cumsum(missing)))
    # latest start at or before each input sample, relative to first_index
    last_start = np.maximum.accumulate(np.where(start_sample, np.arange(total), -1))
    offset = input_index - first_index
    low = offset - span(dec_stages)
    dirty = (low < 0) | (low < last_start[offset])
    low_clip = np.maximum(low, 0)
    dirty |= (missing_prefix[offset + 1] - missing_prefix[low_clip]) > 0

    fresh = np.zeros(offset.size, dtype=bool)
    if offset.size:
        fresh[0] = True
        previous = offset[:-1]
        between = missing_prefix[offset[1:]] - missing_prefix[previous + 1]
        started_between = last_start[offset[1:]] > previous
        fresh[1:] = (between > 0) | started_between

    # start beats by receive position
    received_rank = np.cumsum(received) - 1
    start_positions = 2 * received_rank[np.flatnonzero(start & received)]
    count_upto = np.searchsorted(start_positions, positions, side="right")
    previous_positions = np.concatenate(([-1], positions[:-1]))
    count_before = np.searchsorted(start_positions, previous_positions, side="right")
    start_flag = count_upto > count_before
    return dirty, fresh, start_flag


def _block_float(ssb_index, values, dirty, fresh, start_flag, exp_floor, headroom):
    """The Warm / Measure / Emit machine. Returns presented flags, exponents and bad flags."""
    count = ssb_index.size
    measure = np.max(np.abs(values), axis=(0, 1)) if count else np.zeros(0, dtype=np.int64)
    presented = np.zeros(count, dtype=bool)
    exps = np.zeros(count, dtype=np.int64)
    bad = np.zeros(count, dtype=bool)
    block = ssb_index >> 8
    flagged = dirty | fresh | start_flag
    boundary = np.ones(count, dtype=bool)
    if count:
        boundary[1:] = (block[1:] != block[:-1]) | flagged[1:]
    starts = np.flatnonzero(boundary)
    ends = np.append(starts[1:], count)

    mode = WARM
    current = 0
    peak = 0
    exponent = 0
    for first, end in zip(starts.tolist(), ends.tolist()):
        n = int(ssb_index[first])
        b = n >> 8
        m = int(measure[first])
        is_dirty = bool(dirty[first])
        if start_flag[first]:
            mode = WARM
        if mode == MEASURE and (is_dirty or fresh[first]):
            mode = WARM
        if mode == WARM:
            if not is_dirty and n % BLOCK == 0:
                mode = MEASURE
                current = b
                peak = m
        elif mode == MEASURE:
            if b == current:
                peak = max(peak, m)
            else:
                mode = EMIT
                exponent = block_exponent(peak, headroom, exp_floor)
                current = b
                peak = m
                presented[first] = True
                exps[first] = exponent
        else:
            if b != current:
                exponent = block_exponent(peak, headroom, exp_floor)
                current = b
                peak = 0
            peak = max(peak, m)
            presented[first] = True
            exps[first] = exponent
            bad[first] = is_dirty or bool(fresh[first])

        # rest of the segment: same block, no flags
        if end > first + 1:
            rest_peak = int(measure[first + 1:end].max())
            if mode == MEASURE:
                peak = max(peak, rest_peak)
            elif mode == EMIT:
                peak = max(peak, rest_peak)
                presented[first + 1:end] = True
                exps[first + 1:end] = exponent
    return presented, exps, bad


def run(samples, first_index, dec_stages, nco_step, exp_floor, headroom, num_ant,
        received=None, start=None):
    """Array form of the ingress model.

    Returns a dict of arrays: ssb_index, ssb_exp, ssb_bad, ssb_mantissa [ant, 2, n],
    ssb_saturated [ant, n], search_index, search_exp, search_mantissa, search_saturated,
    search_clip [n],
    the raw 18-bit chain outputs and the per-sample flags.
    """
    samples = as_int(samples)[:num_ant]
    beats = samples.shape[1] // 2
    if first_index % 2:
        raise ValueError("first_index must be even")
    received = np.ones(beats, dtype=bool) if received is None else np.asarray(received, dtype=bool)
    if start is None:
        start = np.zeros(beats, dtype=bool)
        got = np.flatnonzero(received)
        if got.size:
            start[got[0]] = True
    else:
        start = np.asarray(start, dtype=bool).copy()
        got = np.flatnonzero(received)
        if got.size:
            start[got[0]] = True

    values, ssb_index, positions, input_index = _produce(samples, first_index, dec_stages, nco_step,
                                                         received, start)
    dirty, fresh, start_flag = _flags(ssb_index, input_index, positions, first_index, beats,
                                      dec_stages, received, start)
    presented, exps, bad = _block_float(ssb_index, values, dirty, fresh, start_flag, exp_floor, headroom)

    mant, clipped = mantissa(values, exps[None, None, :])
    ssb_sat = clipped.any(axis=1)

    # search stage over every produced SSB-rate sample
    kept = (ssb_index & 1) == 0
    search_values, chosen = halfband(values, kept, HALFBAND_LONG)
    search_index = ssb_index[chosen] >> 1
    search_presented = presented[chosen]
    search_exps = exps[chosen]
    search_mant, search_clipped = mantissa(search_values, search_exps[None, None, :])
    search_sat = search_clipped.any(axis=1)
    # clip field: the largest depth over the antennas and components of a sample
    search_clip = clip_depth(search_values, search_exps[None, None, :]).max(axis=(0, 1))

    saturated = int(ssb_sat[:, presented].sum() + search_sat[:, search_presented].sum())
    return {
        "ssb_index": ssb_index[presented],
        "ssb_exp": exps[presented],
        "ssb_bad": bad[presented],
        "ssb_mantissa": mant[:, :, presented],
        "ssb_saturated": ssb_sat[:, presented],
        "search_index": search_index[search_presented],
        "search_exp": search_exps[search_presented],
        "search_mantissa": search_mant[:, :, search_presented],
        "search_saturated": search_sat[:, search_presented],
        "search_clip": search_clip[search_presented],
        "saturated": saturated,
        "produced_index": ssb_index,
        "produced_values": values,
        "dirty": dirty,
        "fresh": fresh,
        "start": start_flag,
    }


def ingress(samples, first_index, dec_stages, nco_step, exp_floor, headroom, num_ant,
            received=None, start=None):
    """Bit-accurate ingress in the form of the unit's model interface."""
    out = run(samples, first_index, dec_stages, nco_step, exp_floor, headroom, num_ant,
              received, start)
    ssb = []
    for position in range(out["ssb_index"].size):
        ssb.append((int(out["ssb_index"][position]) & 0xFFFF_FFFF,
                    int(out["ssb_exp"][position]),
                    bool(out["ssb_bad"][position]),
                    out["ssb_mantissa"][:, :, position].copy()))
    search = []
    for position in range(out["search_index"].size):
        search.append((int(out["search_index"][position]) & 0xFFFF_FFFF,
                       int(out["search_exp"][position]),
                       out["search_mantissa"][:, :, position].copy(),
                       int(out["search_clip"][position])))
    return {"ssb": ssb, "search": search, "saturated": out["saturated"]}


def ingress_float(samples, first_index, dec_stages, nco_step, num_ant):
    """Floating-point ingress: exact NCO and unquantized halfband chain, no block scaling.

    Returns (ssb_index, complex values [ant, n]) at the ingress output scale for a
    contiguous stream.
    """
    x = np.asarray(samples, dtype=float)[:num_ant]
    z = x[..., 0] + 1j * x[..., 1]
    index = first_index + np.arange(z.shape[-1])
    phase = (index.astype(np.float64) * ((int(nco_step) + (1 << 31)) % (1 << 32) - (1 << 31))) / 2.0**32
    z = z * np.exp(2j * np.pi * phase)
    for position in range(dec_stages, 0, -1):
        taps = coefficients(position)
        kernel = _halfband_kernel(taps)
        z = np.stack([np.convolve(row, kernel)[: row.size] for row in z])
        keep = ((index >> (dec_stages - position)) & 1) == 0
        z = z[:, keep]
        index = index[keep]
    return index >> dec_stages, z


def _halfband_kernel(taps):
    k_count = len(taps)
    kernel = np.zeros(4 * k_count - 1)
    kernel[2 * k_count - 1] = 0.5
    for i, h in enumerate(taps):
        kernel[2 * k_count - 2 - 2 * i] = h / 65536.0
        kernel[2 * k_count + 2 * i] = h / 65536.0
    return kernel


def search_float(ssb_index, z):
    """Floating-point search stage on a contiguous SSB-rate stream from ingress_float.

    Returns (search_index, complex values [ant, n]) for the even SSB-rate indices.
    """
    kernel = _halfband_kernel(HALFBAND_LONG)
    z = np.asarray(z, dtype=complex)
    filtered = np.stack([np.convolve(row, kernel)[: row.size] for row in z])
    keep = (np.asarray(ssb_index) & 1) == 0
    return np.asarray(ssb_index)[keep] >> 1, filtered[:, keep]
