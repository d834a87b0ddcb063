#!/usr/bin/env python3
# =============================================================================
# check.py : channel filter outputs against a direct convolution
# =============================================================================
"""Usage: check.py OUTDIR

Output j of a segment is the 63-tap filter taken at its input 2j, with every
input before the segment's reset or flush read as zero. The result is in
units of 1/16 ADC LSB from inputs in 1/8 LSB, rounded to nearest and held to
+-32767. Segments that end with a drain give all their outputs, the others
may lose the outputs still being computed when the next flush comes.
"""

import json
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

# The filter taps come from their design script, which must leave no cache in rtl/
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "rtl", "fe"))

import gen_fe_coef  # noqa: E402

SHIFT = 14                        # Q15 taps, one bit gained to 1/16 LSB
OUT_MAX = 32767
LOST_MAX = 2                      # outputs in flight at a flush


def expected(inputs, taps):
    """Every output of a segment, each as the pair of values a tie allows."""
    samples = np.array(inputs, dtype=np.int64).reshape(-1, 2)
    length = len(taps)
    padded = np.vstack([np.zeros((length - 1, 2), dtype=np.int64), samples])
    results = []
    for j in range(1, len(samples) // 2 + 1):
        newest = length - 1 + 2 * j - 1
        window = padded[newest - length + 1:newest + 1][::-1]
        acc = (window * taps[:, None]).sum(axis=0)
        low = np.floor_divide(acc, 2**SHIFT)
        rest = acc - low * 2**SHIFT
        near = np.where(rest > 2**(SHIFT - 1), low + 1, low)
        tie_up = np.where(rest == 2**(SHIFT - 1), low + 1, near)
        results.append((np.clip(near, -OUT_MAX, OUT_MAX), np.clip(tie_up, -OUT_MAX, OUT_MAX)))
    return results


def main():
    outdir = sys.argv[1]
    half = np.array(gen_fe_coef.channel(), dtype=np.int64)
    taps = np.concatenate([half, half[-2::-1]])
    with open(os.path.join(outdir, "segments.json")) as handle:
        segments = json.load(handle)
    path = os.path.join(outdir, "out.txt")
    if not os.path.exists(path):
        print("missing out.txt")
        return 1
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    failed = False
    compared = 0
    for number, segment in enumerate(segments):
        wanted = expected(segment["inputs"], taps)
        seen = rows[rows[:, 0] == number][:, 1:] if len(rows) else np.zeros((0, 2))
        if len(seen) > len(wanted):
            print(f"segment {number}: {len(seen)} outputs from {len(segment['inputs'])} inputs")
            failed = True
            continue
        least = len(wanted) if segment["drained"] else len(wanted) - LOST_MAX
        if len(seen) < least:
            print(f"segment {number}: {len(seen)} outputs, expected at least {least}")
            failed = True
        for index, (value, (near, tie_up)) in enumerate(zip(seen, wanted)):
            compared += 1
            if not np.all((value == near) | (value == tie_up)):
                print(f"segment {number} output {index}: {value.tolist()}, expected {near.tolist()}")
                failed = True
                break
    print(f"METRIC fe_chanfilt_outputs_compared {compared}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
