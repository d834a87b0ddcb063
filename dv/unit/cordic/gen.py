#!/usr/bin/env python3
# =============================================================================
# gen.py : CORDIC stimulus and numpy expected values
# =============================================================================
import os
import sys

import numpy as np

CASES = 4000
ANGLE_W = 16
WIDTHS = (16, 20)


def make(width, rng):
    full = 2 ** (width - 1)
    vector = rng.integers(0, 2, CASES)
    radius = full * np.sqrt(rng.uniform(0.0, 1.0, CASES))
    phase = rng.uniform(-np.pi, np.pi, CASES)
    x = np.clip(np.round(radius * np.cos(phase)), -full, full - 1).astype(np.int64)
    y = np.clip(np.round(radius * np.sin(phase)), -full, full - 1).astype(np.int64)
    # Corners and axes
    x[:8] = [full - 1, -full, 0, 0, -full, full - 1, 1, -1]
    y[:8] = [0, 0, full - 1, -full, -full, full - 1, 0, 0]
    angle = rng.integers(-2 ** (ANGLE_W - 1), 2 ** (ANGLE_W - 1), CASES)
    turns = angle / 2 ** ANGLE_W
    rot = (x + 1j * y) * np.exp(2j * np.pi * turns)
    exp_x = np.where(vector == 1, np.hypot(x, y), rot.real)
    exp_y = np.where(vector == 1, 0.0, rot.imag)
    exp_angle = np.where(vector == 1, np.arctan2(y, x) / (2 * np.pi) * 2 ** ANGLE_W, 0.0)
    return vector, x, y, angle, exp_x, exp_y, exp_angle


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(7)
    for width in WIDTHS:
        vector, x, y, angle, exp_x, exp_y, exp_angle = make(width, rng)
        with open(os.path.join(outdir, f"stim_{width}.txt"), "w") as handle:
            for row in zip(vector, x, y, angle):
                handle.write("%d %d %d %d\n" % tuple(int(v) for v in row))
        np.savetxt(os.path.join(outdir, f"expected_{width}.txt"),
                   np.column_stack([vector, exp_x, exp_y, exp_angle]), fmt="%.6f")


if __name__ == "__main__":
    main()
