#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus for the NCO shifter test
# =============================================================================
"""Usage: gen.py OUTDIR

Writes one event per line: "U mode word" loads a frequency word, "S re im"
sends a baseband sample. Segment A holds a constant input at a fractional
2K word for the spectral purity figure. Segment B sends random samples at a negative
8K word and reloads another word halfway.
"""

import json
import os
import sys

import numpy as np

SEGMENT_A = 8192
SEGMENT_B = 4096
WORD_A = int(round(123.4567 * 2**16))
WORD_B1 = int(round(-97.318 * 2**16))
WORD_B2 = int(round(41.0411 * 2**16))
AMPLITUDE = 16000


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    for word in (WORD_A, WORD_B1, WORD_B2):
        assert -2**23 <= word < 2**23
    rng = np.random.default_rng(5)
    events = [("U", 0, WORD_A)]
    events += [("S", AMPLITUDE, 0)] * SEGMENT_A
    events.append(("F", 0, 0))
    events.append(("U", 1, WORD_B1))
    for n in range(SEGMENT_B):
        if n == SEGMENT_B // 2:
            events.append(("U", 1, WORD_B2))
        re, im = rng.integers(-12000, 12001, 2)
        events.append(("S", int(re), int(im)))
    with open(os.path.join(outdir, "events.txt"), "w") as out:
        out.write(f"{len(events)}\n")
        for kind, a, b in events:
            out.write(f"{kind} {a} {b}\n")
    with open(os.path.join(outdir, "setup.json"), "w") as out:
        json.dump({"segment_a": SEGMENT_A, "segment_b": SEGMENT_B}, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
