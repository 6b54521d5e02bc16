"""PSS search: overlap-save matched filter on the FFT engine, five bin-shift hypotheses."""

import functools

import numpy as np

from . import fft as engine
from . import sequences
from .common import as_int, bitlen_array

BLOCK = 128
FRAME = 256
LAGS = 128
GROUPS = 16
LANES = 8
NUM_NID2 = 3
NUM_HYP = 5
CENTER_HYP = 2
SEARCH_DELAY = 27
FORWARD_GAIN = 64
TABLE_GAIN = 4
INDEX_MASK = 0xFFFF_FFFF
BLOCK_MASK = INDEX_MASK >> 7
POWER_MAX = (1 << 32) - 1
TABLE_LIMIT = 1 << 11
HALF_INTEGER_GUARD = 1e-6
# clip loss of a sample in 1/128 of its amplitude, and the largest clip depth
CLIP_UNIT = 128
CLIP_MAX = 7


def lag_to_ssb(index, lag):
    """SSB-rate index of the PSS useful-part start for a peak at lag of the block at index."""
    return (2 * (int(index) + int(lag)) - SEARCH_DELAY) & INDEX_MASK


@functools.lru_cache(maxsize=None)
def useful_part(nid2):
    """p_N[n], n = 0 to 127: the PSS on subcarriers -64 to 62 at the search rate."""
    d = sequences.pss(nid2).astype(float)
    n = np.arange(BLOCK)
    offsets = np.arange(d.size) - 64
    return np.exp(2j * np.pi * np.outer(n, offsets) / BLOCK) @ d


@functools.lru_cache(maxsize=None)
def padded_spectrum(nid2):
    """P_N[k], the 256-point spectrum of p_N padded with 128 zeros."""
    padded = np.concatenate((useful_part(nid2), np.zeros(FRAME - BLOCK)))
    return np.fft.fft(padded)


def _round_half_up(values):
    return np.floor(values + 0.5)


@functools.lru_cache(maxsize=None)
def _spectra():
    table = np.zeros((NUM_NID2, FRAME, 2), dtype=np.int64)
    for nid2 in range(NUM_NID2):
        scaled = np.stack((TABLE_GAIN * padded_spectrum(nid2).real,
                           -TABLE_GAIN * padded_spectrum(nid2).imag), axis=-1)
        distance = np.abs(scaled - np.floor(scaled) - 0.5)
        if distance.min() < HALF_INTEGER_GUARD:
            raise ValueError(f"PSS spectrum of N_ID2 {nid2} has a component at a half-integer")
        table[nid2] = _round_half_up(scaled).astype(np.int64)
    if (np.abs(table).sum(axis=-1) >= TABLE_LIMIT).any():
        raise ValueError("PSS spectrum exceeds the product shift bound")
    table.flags.writeable = False
    return table


def pss_spectra():
    """Table T as int64 [3, 256, 2] of (re, im) = fl(4 conj P_N[k])."""
    return _spectra().copy()


def align(values, steps):
    """A(v, d): v / 4^d rounded half up, for unsigned powers; d may be an array."""
    values = as_int(values)
    steps = as_int(steps)
    shift = np.clip(2 * steps - 1, 0, 62)
    shifted = ((values >> shift) + 1) >> 1
    return np.where(steps <= 0, values, shifted)


def _collect(runs, dropped):
    """Processed blocks in order as (b, exp_prev, mant_prev, exp_cur, mant_cur, clip_loss).

    A run holds (k, exp, mantissa) or (k, exp, mantissa, clip). clip_loss is an array of
    128 sums, for each lag l the clip loss of the samples l to l + 127 of the frame.
    """
    dropped = {int(b) & BLOCK_MASK for b in dropped}
    processed = []
    for run in runs:
        previous = None
        current = None
        history = None
        for sample in run:
            k, exp, mantissa = sample[:3]
            clip = int(sample[3]) if len(sample) > 3 else 0
            if not 0 <= clip <= CLIP_MAX:
                raise ValueError(f"search sample {int(k)} has clip depth {clip}")
            k = int(k) & INDEX_MASK
            if previous is not None and k != (previous + 1) & INDEX_MASK:
                current = None
                history = None
            previous = k
            if k % BLOCK == 0:
                number = k >> 7
                if number in dropped:
                    current = None
                    history = None
                    continue
                current = {"number": number, "exp": int(exp), "samples": [], "clip": []}
            if current is None:
                continue
            if int(exp) != current["exp"]:
                raise ValueError(f"search sample {k} changes the block exponent within its block")
            current["samples"].append(as_int(mantissa))
            current["clip"].append(clip)
            if len(current["samples"]) < BLOCK:
                continue
            block = {"number": current["number"], "exp": current["exp"],
                     "mantissa": np.stack(current["samples"], axis=-1), "clip": current["clip"]}
            if history is not None and (history["number"] + 1) & BLOCK_MASK == block["number"]:
                processed.append((block["number"], history["exp"], history["mantissa"],
                                  block["exp"], block["mantissa"], lag_clip_loss(history["clip"] + block["clip"])))
            history = block
            current = None
    return processed


def forward_input(exp_prev, mant_prev, exp_cur, mant_cur):
    """Engine input of forward frames: (re, im) [..., ant, 256] and the frame exponents [...].

    exp_prev and exp_cur may be arrays over blocks, with mantissas [..., ant, 2, 128].
    """
    exp_prev = as_int(exp_prev)
    exp_cur = as_int(exp_cur)
    frame_exp = np.maximum(exp_prev, exp_cur)
    halves = []
    for exp, mant in ((exp_prev, mant_prev), (exp_cur, mant_cur)):
        shift = (frame_exp - exp)[..., None, None, None]
        t = (2 * as_int(mant)) >> shift
        halves.append(((t + 1) >> 1) * FORWARD_GAIN)
    frame = np.concatenate(halves, axis=-1)
    return frame[..., 0, :], frame[..., 1, :], frame_exp


def product_shift(re, im):
    """s_p = max(0, L_R - 4) of every spectrum [..., 256]."""
    folded = np.concatenate((as_int(re), as_int(im)), axis=-1)
    folded = np.where(folded >= 0, folded, -1 - folded)
    measure = bitlen_array(np.bitwise_or.reduce(folded, axis=-1))
    return np.maximum(0, measure - 4)


def _sat16(values):
    return np.clip(values, -32768, 32767)


def inverse_input(spec_re, spec_im, shift):
    """Y for every N_ID2 and hypothesis of spectra [..., 256]: (re, im) [..., 3, 5, 256]."""
    table = _spectra()
    bins = np.arange(FRAME)
    spec_re = as_int(spec_re)[..., None, :]
    spec_im = as_int(spec_im)[..., None, :]
    shift = as_int(shift)[..., None, None]
    increment = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    lead = spec_re.shape[:-2]
    out_re = np.zeros(lead + (NUM_NID2, NUM_HYP, FRAME), dtype=np.int64)
    out_im = np.zeros_like(out_re)
    for hyp in range(NUM_HYP):
        source = (bins + hyp - CENTER_HYP) % FRAME
        r_re = spec_re[..., source]
        r_im = spec_im[..., source]
        t_re = table[:, :, 0]
        t_im = table[:, :, 1]
        v_re = r_re * t_re - r_im * t_im
        v_im = r_re * t_im + r_im * t_re
        out_re[..., hyp, :] = _sat16((v_re + increment) >> shift)
        out_im[..., hyp, :] = _sat16((v_im + increment) >> shift)
    return out_re, out_im


def hypothesis_maximum(powers, exps):
    """Steps 2 to 4 of the power rules.

    powers: int64 [..., 5, ant, 128], exps: [..., 5, ant]. Returns (B_4, H_4, E_4).
    """
    exps = as_int(exps)
    combined_exp = exps.max(axis=-1)
    combined = np.zeros(powers.shape[:-2] + (LAGS,), dtype=np.int64)
    for antenna in range(powers.shape[-2]):
        steps = (combined_exp - exps[..., antenna])[..., None]
        combined = combined + align(powers[..., antenna, :], steps)
    combined = np.minimum(combined, POWER_MAX)
    best = combined[..., 0, :]
    best_hyp = np.zeros(best.shape, dtype=np.int64)
    best_exp = combined_exp[..., 0]
    for hyp in range(1, NUM_HYP):
        exp = np.maximum(best_exp, combined_exp[..., hyp])
        old = align(best, (exp - best_exp)[..., None])
        new = align(combined[..., hyp, :], (exp - combined_exp[..., hyp])[..., None])
        take = new > old
        best = np.where(take, new, old)
        best_hyp = np.where(take, hyp, best_hyp)
        best_exp = exp
    return best, best_hyp, best_exp


def process_blocks(exp_prev, mant_prev, exp_cur, mant_cur):
    """Lag powers of processed blocks given as arrays over blocks [n] and [n, ant, 2, 128].

    Returns power [n, 3, 128], hyp [n, 3, 128] and exp [n, 3].
    """
    in_re, in_im, frame_exp = forward_input(exp_prev, mant_prev, exp_cur, mant_cur)
    frame_exp = np.broadcast_to(frame_exp[..., None], in_re.shape[:-1])
    spec_re, spec_im, spec_exp, _ = engine.fft(in_re, in_im, frame_exp)
    shift = product_shift(spec_re, spec_im)
    frames_re, frames_im = inverse_input(spec_re, spec_im, shift)
    frames_exp = np.broadcast_to((spec_exp + shift)[..., None, None], frames_re.shape[:-1])
    z_re, z_im, z_exp, _ = engine.fft(frames_re, frames_im, frames_exp, inverse=True)
    lag_power = z_re[..., :LAGS] ** 2 + z_im[..., :LAGS] ** 2
    # [n, ant, 3, 5, lag] to [n, 3, 5, ant, lag]
    powers = np.moveaxis(lag_power, -4, -2)
    exps = np.moveaxis(z_exp, -3, -1)
    return hypothesis_maximum(powers, exps)


def process_block(exp_prev, mant_prev, exp_cur, mant_cur):
    """Lag powers of one processed block: list over N_ID2 of (exp, power[128], hyp[128])."""
    power, hyp, exp = process_blocks(np.array([exp_prev]), as_int(mant_prev)[None], np.array([exp_cur]),
                                     as_int(mant_cur)[None])
    return [(int(exp[0, nid2]), power[0, nid2], hyp[0, nid2]) for nid2 in range(NUM_NID2)]


def block_regions(runs, num_ant, dropped=()):
    """Processed blocks as (index, regions, clip_loss) with regions as in process_block."""
    out = []
    for number, exp_prev, mant_prev, exp_cur, mant_cur, loss in _collect(runs, dropped):
        regions = process_block(exp_prev, mant_prev[:num_ant], exp_cur, mant_cur[:num_ant])
        out.append(((BLOCK * (number - 1)) & INDEX_MASK, regions, loss))
    return out


def clip_loss(clips):
    """Loss 128 - (128 >> c) of every sample of clip depth c: the clamp kept about 2^-c of it."""
    clips = np.asarray(clips, dtype=np.int64)
    return CLIP_UNIT - (CLIP_UNIT >> clips)


def lag_clip_loss(clips):
    """Per-lag sums of the clip loss over the 128-sample windows of a 256-sample frame."""
    prefix = np.concatenate(([0], np.cumsum(clip_loss(clips))))
    return prefix[BLOCK:2 * BLOCK] - prefix[:BLOCK]


def beats_of(index, regions, loss=0):
    """The 48 output beats of one block."""
    beats = []
    counts = np.zeros(LAGS, dtype=np.int64) + np.asarray(loss, dtype=np.int64)
    for nid2, (exp, power, hyp) in enumerate(regions):
        for group in range(GROUPS):
            lanes = slice(LANES * group, LANES * group + LANES)
            beats.append({"index": index, "nid2": nid2, "group": group, "last": int(group == GROUPS - 1),
                          "clip_loss": [int(v) for v in counts[lanes]], "exp": exp, "power": [int(v) for v in power[lanes]],
                          "hyp": [int(v) for v in hyp[lanes]]})
    return beats


def pss_search(runs, num_ant, dropped=()):
    """Bit-accurate output beats of the PSS search for runs of (k, exp, mantissa [ant, 2][, clip])."""
    beats = []
    for index, regions, loss in block_regions(runs, num_ant, dropped):
        beats.extend(beats_of(index, regions, loss))
    return beats


def regions_of(beats):
    """Group output beats back into (index, regions, clip_loss) per block."""
    blocks = []
    for start in range(0, len(beats), NUM_NID2 * GROUPS):
        chunk = beats[start:start + NUM_NID2 * GROUPS]
        regions = []
        for nid2 in range(NUM_NID2):
            part = chunk[nid2 * GROUPS:(nid2 + 1) * GROUPS]
            power = np.array([v for beat in part for v in beat["power"]], dtype=np.int64)
            hyp = np.array([v for beat in part for v in beat["hyp"]], dtype=np.int64)
            regions.append((part[0]["exp"], power, hyp))
        part = chunk[:GROUPS]
        loss = np.array([v for beat in part for v in beat.get("clip_loss", [0] * LANES)], dtype=np.int64)
        blocks.append((chunk[0]["index"], regions, loss))
    return blocks


def pss_search_float(first, x):
    """Floating-point search on contiguous complex search-rate samples x [ant, n] from index first.

    Returns (index, regions) for every block whose frame lies inside x, with
    regions a list over N_ID2 of (power [128] as float, hyp [128]); the power
    is 2^32 times the sum over the antennas of |c_m[l]|^2, in the units of P x 4^E.
    """
    x = np.asarray(x, dtype=complex)
    first = int(first)
    offset = (-first) % BLOCK
    out = []
    start = offset
    while start + FRAME <= x.shape[1]:
        spectrum = np.fft.fft(x[:, start:start + FRAME], axis=-1)
        regions = []
        for nid2 in range(NUM_NID2):
            reference = np.conj(padded_spectrum(nid2))
            best = None
            best_hyp = np.zeros(LAGS, dtype=np.int64)
            for hyp in range(NUM_HYP):
                shifted = np.roll(spectrum, -(hyp - CENTER_HYP), axis=-1)
                corr = np.fft.ifft(shifted * reference, axis=-1)[:, :LAGS]
                power = float(1 << 32) * (np.abs(corr) ** 2).sum(axis=0)
                if best is None:
                    best = power
                    continue
                take = power > best
                best = np.where(take, power, best)
                best_hyp = np.where(take, hyp, best_hyp)
            regions.append((best, best_hyp))
        out.append(((first + start) & INDEX_MASK, regions))
        start += BLOCK
    return out
