#!/usr/bin/env python3
# =============================================================================
# gen.py : OFDM input 6 dB below the tuner AGC target
# =============================================================================
"""Usage: gen.py OUTDIR

The reset bench input of reset_unknown, 6 dB below the AGC target, so that
the tuner word must move by about 96 steps before the AGC locks. At the reset
loop gain the AGC hands over between 320,000 and 400,000 clocks.
"""

import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
LEVEL_DB = -6.0
CLOCKS = 450000

if __name__ == "__main__":
    sys.exit(subprocess.call([
        sys.executable, os.path.join(HERE, "..", "reset_unknown", "gen.py"),
        "--level", str(LEVEL_DB), "--clocks", str(CLOCKS), sys.argv[1]]))
