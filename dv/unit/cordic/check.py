#!/usr/bin/env python3
# =============================================================================
# check.py : CORDIC accuracy against numpy
# =============================================================================
import os
import sys

import numpy as np

ANGLE_W = 16
LIMITS = {"angle_err_max_lsb": 1.5, "mag_err_max_lsb": 1.5, "rot_err_max_lsb": 2.5}


def main():
    outdir = sys.argv[1]
    failed = False
    for width in (16, 20):
        expected = np.loadtxt(os.path.join(outdir, f"expected_{width}.txt"))
        result = np.loadtxt(os.path.join(outdir, f"result_{width}.txt"))
        if result.shape != expected.shape:
            print(f"FAIL width {width}: {len(result)} results for {len(expected)} inputs")
            failed = True
            continue
        vector = expected[:, 0] == 1
        # Angles of short vectors are limited by the input grid, not the CORDIC.
        strong = vector & (expected[:, 1] >= 2 ** (width - 4))
        angle_err = (result[:, 3] - expected[:, 3] + 2 ** (ANGLE_W - 1)) % 2 ** ANGLE_W - 2 ** (ANGLE_W - 1)
        mag_err = result[:, 1] - expected[:, 1]
        rot_err = np.hypot(result[:, 1] - expected[:, 1], result[:, 2] - expected[:, 2])
        figures = {
            "angle_err_max_lsb": np.max(np.abs(angle_err[strong])),
            "angle_err_rms_lsb": np.sqrt(np.mean(angle_err[strong] ** 2)),
            "mag_err_max_lsb": np.max(np.abs(mag_err[vector])),
            "mag_err_rms_lsb": np.sqrt(np.mean(mag_err[vector] ** 2)),
            "rot_err_max_lsb": np.max(rot_err[~vector]),
            "rot_err_db_full_scale": 20 * np.log10(np.sqrt(np.mean(rot_err[~vector] ** 2)) / 2 ** (width - 1)),
        }
        for name, value in figures.items():
            print(f"METRIC cordic{width}_{name} {value:.4f}")
            if name in LIMITS and value > LIMITS[name]:
                print(f"FAIL width {width}: {name} {value:.3f} above {LIMITS[name]}")
                failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
