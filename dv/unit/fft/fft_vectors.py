#!/usr/bin/env python3
"""Frames, expected results and phase settings for the FFT engine testbench."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

from ffmodel import fft as reference  # noqa: E402

LANES = 8
BEATS = 32

# phase: (name, clients, frames per client, input gaps, output ready percent)
PHASES = [
    ("throughput", (0,), 6, False, 100),
    ("priority", (0, 1), 4, False, 100),
    ("random", (0, 1), 10, True, 70),
    ("backpressure", (0, 1), 6, True, 20),
    ("reset", (0, 1), 3, True, 70),
    ("after_reset", (0, 1), 1, False, 100),
]
RESET_PHASE = 4

# (level bits, input exponent) of the sweep frames: L = bits - 1
SWEEP = ((1, 1), (3, 0), (3, 7), (6, 12), (9, 3), (11, 20), (12, 0), (13, 30), (15, 2))


def expected_output(frame):
    """One frame through the reference model: the bins, the output exponent and the rank shift count S."""
    out_re, out_im, out_exp, shift = reference.fft(
        frame["re"], frame["im"], frame["exp"], bool(frame["inverse"])
    )
    return out_re, out_im, int(out_exp), int(shift)


def content(kind, rng):
    n = np.arange(reference.N)
    if kind == "random_full":
        return rng.integers(-32768, 32768, reference.N), rng.integers(-32768, 32768, reference.N)
    if kind == "random_10bit":
        return rng.integers(-512, 512, reference.N), rng.integers(-512, 512, reference.N)
    if kind == "random_level":
        level = 1 << int(rng.integers(1, 16))
        return rng.integers(-level, level, reference.N), rng.integers(-level, level, reference.N)
    if kind == "random_small":
        return rng.integers(-40, 41, reference.N), rng.integers(-40, 41, reference.N)
    if kind in ("random_tiny", "tiny_low_exp"):
        return rng.integers(-4, 4, reference.N), rng.integers(-4, 4, reference.N)
    if kind == "impulse":
        re = np.zeros(reference.N, dtype=np.int64)
        im = np.zeros(reference.N, dtype=np.int64)
        position = int(rng.integers(0, reference.N))
        re[position] = int(rng.choice([32767, -32768]))
        im[position] = int(rng.choice([32767, -32768, 0]))
        return re, im
    if kind == "dc_max":
        return np.full(reference.N, 32767), np.full(reference.N, 32767)
    if kind == "dc_min":
        return np.full(reference.N, -32768), np.full(reference.N, -32768)
    if kind == "nyquist":
        sign = np.where(n % 2 == 0, 1, -1)
        return np.where(sign > 0, 32767, -32768), np.where(sign > 0, -32768, 32767)
    if kind == "tone":
        bin_index = int(rng.integers(0, reference.N))
        phase = 2.0 * np.pi * bin_index * n / reference.N
        return np.round(32767 * np.cos(phase)), np.round(32767 * np.sin(phase))
    if kind == "zero":
        return np.zeros(reference.N), np.zeros(reference.N)
    raise ValueError(kind)


KINDS = [
    "random_full",
    "random_10bit",
    "random_small",
    "random_tiny",
    "tiny_low_exp",
    "random_level",
    "random_level",
    "impulse",
    "dc_max",
    "dc_min",
    "nyquist",
    "tone",
    "zero",
]


def make_frames(seed):
    rng = np.random.default_rng(seed)
    frames = []
    kind_order = [KINDS[int(k)] for k in rng.permutation(len(KINDS))]
    made = 0
    for phase, (name, clients, count, _, _) in enumerate(PHASES):
        for client in clients:
            index = 0
            while index < count:
                kind = kind_order[made % len(kind_order)]
                made += 1
                re, im = content(kind, rng)
                frame = {
                    "name": f"{name}/{client}/{index}/{kind}",
                    "phase": phase,
                    "client": client,
                    "tag": int(rng.integers(0, 64)),
                    "inverse": int(rng.integers(0, 2)),
                    "exp": int(rng.integers(0, 3 if kind == "tiny_low_exp" else 41)),
                    "re": np.asarray(re, dtype=np.int64),
                    "im": np.asarray(im, dtype=np.int64),
                }
                frames.append(frame)
                index += 1
                # a forward frame followed by the inverse of its own result
                if index < count and kind in ("random_full", "random_10bit", "random_level", "tone"):
                    out_re, out_im, out_exp, shift = expected_output(dict(frame, inverse=0))
                    frame["inverse"] = 0
                    frames.append(
                        {
                            "name": f"{name}/{client}/{index}/round_trip",
                            "phase": phase,
                            "client": client,
                            "tag": int(rng.integers(0, 64)),
                            "inverse": 1,
                            "exp": out_exp,
                            "re": out_re,
                            "im": out_im,
                            "origin": frame,
                            "origin_shift": shift,
                        }
                    )
                    index += 1
    # every rank shift count and every normalization case, in the random phase
    for position, (bits, exp) in enumerate(SWEEP):
        level = 1 << bits
        frames.append(
            {
                "name": f"random/{position % 2}/sweep_{bits}_{exp}",
                "phase": 2,
                "client": position % 2,
                "tag": int(rng.integers(0, 64)),
                "inverse": int(rng.integers(0, 2)),
                "exp": exp,
                "re": rng.integers(-level, level, reference.N),
                "im": rng.integers(-level, level, reference.N),
            }
        )
    frames.sort(key=lambda frame: frame["phase"])
    # largest exponent that does not saturate, in the first phase
    re, im = content("random_full", rng)
    frames.insert(
        1,
        {
            "name": "throughput/0/exp_max",
            "phase": 0,
            "client": 0,
            "tag": 63,
            "inverse": 0,
            "exp": 63 - int(reference.shift_count(re, im)),
            "re": re,
            "im": im,
        },
    )
    return frames


def check_numpy(frame, out_re, out_im, out_exp, shift):
    """Compare one frame with numpy.fft within the worst-case rounding bound of its shift count."""
    scale = out_exp - frame["exp"]
    x = frame["re"] + 1j * frame["im"]
    exact = (np.fft.ifft(x) * reference.N if frame["inverse"] else np.fft.fft(x)) / 2.0**scale
    error = np.max(np.abs(out_re + 1j * out_im - exact))
    bound = reference.error_bound(shift)
    ok = error <= bound
    if "origin" in frame:
        origin = frame["origin"]
        total = out_exp - origin["exp"]
        scaled = (out_re + 1j * out_im) * 2.0**total / reference.N
        round_trip = np.max(np.abs(scaled - (origin["re"] + 1j * origin["im"])))
        # the first pass error passes the inverse with gain N, the second is scaled by 2^total / N
        first = reference.error_bound(frame["origin_shift"]) * 2.0 ** (frame["exp"] - origin["exp"])
        limit = first + bound * 2.0**total / reference.N
        ok = ok and round_trip <= limit
    return ok, error, bound


def word(re, im):
    return f"{(int(im) & 0xFFFF) << 16 | (int(re) & 0xFFFF):08x}"


def write_frame(handle, header, re, im):
    handle.write(header + "\n")
    for beat in range(BEATS):
        lanes = range(beat * LANES, beat * LANES + LANES)
        handle.write(" ".join(word(re[k], im[k]) for k in lanes) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=33)
    args = parser.parse_args()

    frames = make_frames(args.seed)
    outputs = [expected_output(frame) for frame in frames]
    failures = 0
    with open(f"{args.outdir}/frames.txt", "w", encoding="ascii") as frames_file, open(
        f"{args.outdir}/expected.txt", "w", encoding="ascii"
    ) as expected_file:
        frames_file.write(f"{len(frames)}\n")
        expected_file.write(f"{len(frames)}\n")
        for frame, (out_re, out_im, out_exp, shift) in zip(frames, outputs):
            ok, error, bound = check_numpy(frame, out_re, out_im, out_exp, shift)
            if not ok:
                failures += 1
                print(f"numpy check failed: {frame['name']} error {error:.2f} bound {bound:.2f}")
            header = " ".join(
                str(value)
                for value in (frame["phase"], frame["client"], frame["tag"], frame["inverse"])
            )
            write_frame(frames_file, f"{header} {frame['exp']}", frame["re"], frame["im"])
            write_frame(expected_file, f"{header} {out_exp}", out_re, out_im)
    with open(f"{args.outdir}/phases.txt", "w", encoding="ascii") as phase_file:
        phase_file.write(f"{len(PHASES)} {RESET_PHASE}\n")
        for name, _, _, gaps, ready in PHASES:
            phase_file.write(f"{int(gaps)} {ready}\n")
    shifts = {shift for _, _, _, shift in outputs}
    norms = {int(reference.normalization(f["re"], f["im"], f["exp"], bool(f["inverse"]))) for f in frames}
    missing = sorted({0, 5, 6, 7, 8, 9} - shifts)
    if missing or len(norms) < 4:
        failures += 1
        print(f"shift counts {sorted(shifts)} and left shifts {sorted(norms)} leave a case out")
    print(f"{len(frames)} frames, shift counts {sorted(shifts)}, left shifts {sorted(norms)}, "
          f"{failures} failed checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
