#!/usr/bin/env python3
"""Write CORDIC test vectors with their floating-point results."""

import argparse

import numpy as np

PHASE_STEPS = 1 << 16
ROTATE = 0
VECTOR = 1


def directed(in_width):
    full = (1 << (in_width - 1)) - 1
    low = -(1 << (in_width - 1))
    points = [(full, 0), (low, 0), (0, full), (0, low), (full, full), (low, low), (low, full),
              (full, low), (1, 0), (-1, 0), (0, 1), (0, -1), (3, -2), (-5, 7)]
    rows = []
    # rotation of axes and corners across every octant boundary
    for x, y in points:
        for octant in range(8):
            base = octant * (PHASE_STEPS // 8)
            for step in (-1, 0, 1):
                rows.append((ROTATE, x, y, (base + step) % PHASE_STEPS))
    # vectoring of axes, diagonals and near-axis points in every quadrant
    for x, y in points + [(0, 0), (full, 1), (full, -1), (low, 1), (low, -1), (1, full),
                          (-1, full), (1, low), (-1, low)]:
        rows.append((VECTOR, x, y, 0))
    return rows


def random_rows(rng, in_width, count):
    limit = 1 << (in_width - 1)
    rows = []
    x = rng.integers(-limit, limit, count)
    y = rng.integers(-limit, limit, count)
    phase = rng.integers(0, PHASE_STEPS, count)
    rows += [(ROTATE, int(a), int(b), int(p)) for a, b, p in zip(x, y, phase)]

    x = rng.integers(-limit, limit, count)
    y = rng.integers(-limit, limit, count)
    rows += [(VECTOR, int(a), int(b), 0) for a, b in zip(x, y)]

    # magnitudes spread evenly in log scale, so small vectors are covered
    radius = np.exp(rng.uniform(0.0, np.log(limit - 1), count))
    angle = rng.uniform(0.0, 2 * np.pi, count)
    x = np.clip(np.round(radius * np.cos(angle)), -limit, limit - 1).astype(int)
    y = np.clip(np.round(radius * np.sin(angle)), -limit, limit - 1).astype(int)
    phase = rng.integers(0, PHASE_STEPS, count)
    for a, b, p in zip(x, y, phase):
        rows.append((ROTATE, int(a), int(b), int(p)))
        rows.append((VECTOR, int(a), int(b), 0))
    return rows


def expected(mode, x, y, phase):
    vector = complex(x, y)
    if mode == ROTATE:
        turned = vector * np.exp(2j * np.pi * phase / PHASE_STEPS)
        return turned.real, turned.imag
    angle = np.angle(vector) / (2 * np.pi) * PHASE_STEPS
    return abs(vector), angle % PHASE_STEPS


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--in-width", type=int, default=18)
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    rows = directed(args.in_width) + random_rows(rng, args.in_width, args.count)
    order = rng.permutation(len(rows))
    with open(args.out, "w", encoding="ascii") as handle:
        for index in order:
            mode, x, y, phase = rows[index]
            first, second = expected(mode, x, y, phase)
            handle.write(f"{mode} {x} {y} {phase} {first:.6f} {second:.6f}\n")


if __name__ == "__main__":
    main()
