#!/usr/bin/env python3
# =============================================================================
# gen.py : channel filter stimulus with flushes, resets and close inputs
# =============================================================================
"""Usage: gen.py OUTDIR

Writes stimulus.txt, one event a line as four integers: kind, clocks, re, im.
Kind 0 is a sample after that many idle clocks, 1 a flush and 2 a reset of
that many clocks, 3 idle clocks. Segments start at a reset or flush. Inputs
come 18 clocks apart as at 8 MHz, and now and then two output requests come
close together, as when the Farrow places two outputs on one input, so that
one computation starts straight after the other. These pairs are placed early
in most segments, while taps older than the flush are still masked.
"""

import json
import os
import sys

import numpy as np

SLOT = 32                          # clocks of one output computation
GAP = 18                           # input spacing at 8 MHz
CLOSE_GAPS = [(9, 9), (9, 18), (18, 9)]
SEGMENTS = 14
LIMIT = 16383                      # +-2047.875 ADC LSB in units of 1/8 LSB
DRAIN = 160                        # idle clocks that let every output leave
SEED = 5

# Event kinds, as the testbench reads them
SAMPLE, FLUSH, RESET, IDLE = range(4)


def segment(rng, inputs, close_share, early_only, amplitude):
    """Sample events of one segment, every output request given its slot."""
    events = []
    previous_start = -SLOT
    time = 0
    gaps = (GAP, GAP)
    for index in range(1, inputs + 1):
        if index % 2 == 1:
            close = rng.random() < close_share and (not early_only or index < 48)
            gaps = CLOSE_GAPS[rng.integers(len(CLOSE_GAPS))] if close else (GAP, GAP)
        gap = gaps[(index - 1) % 2]
        time += gap
        if index % 2 == 0:
            # Hold a request back until the one before it has started, so
            # that at most one waits
            if time < previous_start:
                gap += previous_start - time
                time = previous_start
            previous_start = max(time + 1, previous_start + SLOT)
        value = rng.integers(-amplitude, amplitude + 1, size=2)
        events.append((SAMPLE, gap, int(value[0]), int(value[1])))
    return events


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    events = []
    segments = []
    for number in range(SEGMENTS):
        start = RESET if number % 4 == 0 else FLUSH
        events.append((start, int(rng.integers(1, 6)), 0, 0))
        inputs = int(rng.integers(60, 180))
        amplitude = LIMIT if number % 3 == 2 else 12000
        body = segment(rng, inputs, 0.35, number % 2 == 0, amplitude)
        events += body
        drained = number % 3 != 1
        if drained:
            events.append((IDLE, DRAIN, 0, 0))
        segments.append({"inputs": [[e[2], e[3]] for e in body], "drained": drained})
    with open(os.path.join(outdir, "stimulus.txt"), "w") as out:
        out.write(f"{len(events)}\n")
        for event in events:
            out.write(" ".join(str(v) for v in event) + "\n")
    with open(os.path.join(outdir, "segments.json"), "w") as out:
        json.dump(segments, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
