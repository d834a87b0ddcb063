#!/usr/bin/env python3
# =============================================================================
# check.py : NCO spur-free range and error against an exact phase model
# =============================================================================
"""Usage: check.py OUTDIR

The model phase of sample n is the sum of the increments word*2^16/Nu on a
32-bit accumulator that starts at zero after a flush, applied to the input as
exp(+j*phase). Segment A gives the spur-free range from a Kaiser-windowed FFT
of 8192 samples (bin 1/8192 of fs_bb, +-24 bins around the carrier left out).
"""

import json
import os
import sys

import numpy as np

SFDR_LIMIT_DB = 80.0
ERROR_LIMIT_DB = -75.0
GUARD_BINS = 24


def increment(mode, word):
    return (word << (3 if mode else 5)) % 2**32


def main():
    outdir = sys.argv[1]
    with open(os.path.join(outdir, "events.txt")) as handle:
        lines = handle.read().split("\n")[1:]
    path = os.path.join(outdir, "nco_out.txt")
    if not os.path.exists(path):
        print("missing nco_out.txt")
        return 1
    output = np.loadtxt(path, dtype=int, ndmin=2)
    output = output[:, 0] + 1j * output[:, 1]
    with open(os.path.join(outdir, "setup.json")) as handle:
        setup = json.load(handle)

    phases, inputs, segment = [], [], []
    phase, step, part = 0, 0, 0
    for line in lines:
        if not line:
            continue
        kind, a, b = line.split()
        if kind == "U":
            step = increment(int(a), int(b))
        elif kind == "F":
            phase, step, part = 0, 0, part + 1
        else:
            phases.append(phase)
            inputs.append(int(a) + 1j * int(b))
            segment.append(part)
            phase = (phase + step) % 2**32
    phases = np.array(phases, dtype=float)
    inputs = np.array(inputs)
    segment = np.array(segment)
    if len(output) != len(inputs):
        print(f"{len(output)} outputs for {len(inputs)} inputs")
        return 1
    expected = inputs * np.exp(2j * np.pi * phases / 2**32)

    failed = False
    for part in (0, 1):
        mask = segment == part
        error = output[mask] - expected[mask]
        ratio = 10 * np.log10(np.sum(np.abs(error)**2) / np.sum(np.abs(expected[mask])**2))
        print(f"METRIC segment{part}_error_db {ratio:.2f}")
        if ratio > ERROR_LIMIT_DB:
            print(f"segment {part}: error {ratio:.2f} dB above {ERROR_LIMIT_DB}")
            failed = True

    tone = output[segment == 0][:setup["segment_a"]]
    window = np.kaiser(len(tone), 20)
    spectrum = np.abs(np.fft.fft(tone * window))**2
    peak = int(np.argmax(spectrum))
    guard = (np.arange(len(tone)) - peak + len(tone) // 2) % len(tone) - len(tone) // 2
    spurs = spectrum[np.abs(guard) > GUARD_BINS]
    sfdr = 10 * np.log10(spectrum[peak] / spurs.max())
    expected_bin = int(round(increment(0, int(lines[0].split()[2])) / 2**32 * len(tone))) % len(tone)
    print(f"METRIC sfdr_db {sfdr:.2f}")
    print(f"METRIC peak_bin {peak} expected {expected_bin}")
    if peak != expected_bin:
        print("carrier at the wrong frequency")
        failed = True
    if sfdr < SFDR_LIMIT_DB:
        print(f"spur-free range {sfdr:.2f} dB below {SFDR_LIMIT_DB}")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
