#!/usr/bin/env python3
# =============================================================================
# gen.py : carrier and sampling loops in 8K guard 1/32 at 90 ppm
# =============================================================================
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "trk_loops"))
import gen as loops  # noqa: E402

loops.MODE = 1
loops.GUARD = 0
loops.SYMBOLS = 200
loops.SAMPLING_OFFSET = 90e-6
loops.CARRIER_OFFSET = -5.0 - 0.0213
loops.FRAC_WORD = -int(round((loops.CARRIER_OFFSET + 5.0 + 0.0071) * 65536))
loops.INT_WORD = 5 * 65536
loops.PROFILE_POINTS = 4096
loops.PROFILE_DELAY = 40.0

if __name__ == "__main__":
    loops.main()
