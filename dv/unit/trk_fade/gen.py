#!/usr/bin/env python3
# =============================================================================
# gen.py : carrier and sampling loops through 20 windows of noise alone
# =============================================================================
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "trk_loops"))
import gen as loops  # noqa: E402

loops.SYMBOLS = 200
loops.FADE = (50, 20)
loops.RAMP_START = loops.SYMBOLS

if __name__ == "__main__":
    loops.main()
