"""Bit-accurate PSS search, written from the PSS search section of the specification."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "scripts"))

from ffmodel import fft as engine  # noqa: E402
import gen_pss_spectra  # noqa: E402

BLOCK = 128
NFFT = 256
LAGS = 128
GROUP = 8
NUM_NID2 = 3
NUM_HYP = 5
CENTER_HYP = 2
FORWARD_GAIN_SHIFT = 6
PRODUCT_SHIFT_BIAS = 4
POWER_MAX = (1 << 32) - 1
SEARCH_DELAY = 27
INDEX_MASK = 0xFFFF_FFFF
BLOCK_MASK = (1 << 25) - 1

_TABLE = None


def pss_spectra():
    global _TABLE
    if _TABLE is None:
        _TABLE = gen_pss_spectra.spectra()
    return _TABLE


def lag_to_ssb(index, lag):
    return (2 * (index + lag) - SEARCH_DELAY) & INDEX_MASK


def processed_blocks(runs, dropped=()):
    """Blocks b whose samples b-1 and b were accepted back to back within one run."""
    dropped = {b & BLOCK_MASK for b in dropped}
    blocks = {}
    order = []
    for run in runs:
        collecting = None
        expect = None
        complete = None
        prev_complete = False
        for k, exp, mantissa in run:
            contiguous = expect is not None and k == expect
            if k % BLOCK == 0:
                b = (k >> 7) & BLOCK_MASK
                history = contiguous and prev_complete and complete == b - 1
                if b in dropped:
                    collecting = None
                else:
                    collecting = {"block": b, "exp": exp, "samples": [mantissa], "history": history}
            elif collecting is not None and contiguous:
                collecting["samples"].append(mantissa)
            else:
                collecting = None
            prev_complete = False
            if collecting is not None and k % BLOCK == BLOCK - 1:
                b = collecting["block"]
                blocks[b] = (collecting["exp"], np.stack(collecting["samples"], axis=-1))
                if collecting["history"]:
                    order.append(b)
                complete = b
                prev_complete = True
                collecting = None
            expect = (k + 1) & INDEX_MASK
    return [(b, blocks[(b - 1) & BLOCK_MASK], blocks[b]) for b in order]


def align_mantissa(m, d):
    t = (2 * m) >> d
    return (t + 1) >> 1


def peak_length(re, im):
    folded = np.concatenate((re.ravel(), im.ravel()))
    folded = np.where(folded >= 0, folded, -1 - folded)
    merged = int(np.bitwise_or.reduce(folded))
    return merged.bit_length()


def power_align(v, d):
    """A(v, d): v / 4^d rounded half up, element-wise on int arrays."""
    v = np.asarray(v, dtype=np.int64)
    if d == 0:
        return v.copy()
    if d > 16:
        return np.zeros_like(v)
    return ((v >> (2 * d - 1)) + 1) >> 1


def sat16(v):
    return np.clip(v, -32768, 32767)


def forward_frame(prev, cur, num_ant):
    """Engine input of the forward frames: [ant, 256] I and Q and the exponent."""
    e1, m1 = prev
    e2, m2 = cur
    frame_exp = max(e1, e2)
    mant = np.concatenate((align_mantissa(np.asarray(m1, dtype=np.int64), frame_exp - e1),
                           align_mantissa(np.asarray(m2, dtype=np.int64), frame_exp - e2)), axis=-1)
    mant = mant[:num_ant] << FORWARD_GAIN_SHIFT
    return mant[:, 0, :], mant[:, 1, :], frame_exp


def product_frame(spec_re, spec_im, shift, nid2, hyp):
    table = pss_spectra()[nid2]
    m = hyp - CENTER_HYP
    k = np.arange(NFFT)
    r_re = spec_re[(k + m) % NFFT]
    r_im = spec_im[(k + m) % NFFT]
    v_re = r_re * table[:, 0] - r_im * table[:, 1]
    v_im = r_re * table[:, 1] + r_im * table[:, 0]
    if shift > 0:
        half = 1 << (shift - 1)
        v_re = (v_re + half) >> shift
        v_im = (v_im + half) >> shift
    return sat16(v_re), sat16(v_im)


def block_result(block, prev, cur, num_ant):
    """Output beats of one processed block, with the engine frames for inspection."""
    in_re, in_im, frame_exp = forward_frame(prev, cur, num_ant)
    spectra = []
    for ant in range(num_ant):
        re, im, out_exp, _ = engine.fft(in_re[ant], in_im[ant], frame_exp, inverse=False)
        shift = max(0, peak_length(re, im) - PRODUCT_SHIFT_BIAS)
        spectra.append((re, im, int(out_exp), shift))
    index = ((block - 1) << 7) & INDEX_MASK
    beats = []
    for nid2 in range(NUM_NID2):
        best = None
        best_hyp = None
        run_exp = None
        for hyp in range(NUM_HYP):
            powers = []
            exps = []
            for ant in range(num_ant):
                re, im, spec_exp, shift = spectra[ant]
                y_re, y_im = product_frame(re, im, shift, nid2, hyp)
                z_re, z_im, z_exp, _ = engine.fft(y_re, y_im, spec_exp + shift, inverse=True)
                z_re = z_re[:LAGS]
                z_im = z_im[:LAGS]
                powers.append(z_re * z_re + z_im * z_im)
                exps.append(int(z_exp))
            hyp_exp = max(exps)
            combined = sum(power_align(p, hyp_exp - x) for p, x in zip(powers, exps))
            combined = np.minimum(combined, POWER_MAX)
            if hyp == 0:
                run_exp = hyp_exp
                best = combined
                best_hyp = np.zeros(LAGS, dtype=np.int64)
            else:
                new_exp = max(run_exp, hyp_exp)
                old = power_align(best, new_exp - run_exp)
                new = power_align(combined, new_exp - hyp_exp)
                take = new > old
                best = np.where(take, new, old)
                best_hyp = np.where(take, hyp, best_hyp)
                run_exp = new_exp
        for group in range(LAGS // GROUP):
            lanes = slice(GROUP * group, GROUP * group + GROUP)
            beats.append({
                "index": index,
                "nid2": nid2,
                "group": group,
                "last": int(group == LAGS // GROUP - 1),
                "exp": run_exp,
                "power": [int(v) for v in best[lanes]],
                "hyp": [int(v) for v in best_hyp[lanes]],
            })
    return beats


def pss_search(runs, num_ant, dropped=()):
    beats = []
    for block, prev, cur in processed_blocks(runs, dropped):
        beats.extend(block_result(block, prev, cur, num_ant))
    return beats
