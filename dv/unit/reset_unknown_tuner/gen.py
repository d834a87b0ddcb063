#!/usr/bin/env python3
# =============================================================================
# gen.py : OFDM input 6 dB below the tuner AGC target
# =============================================================================
"""Usage: gen.py OUTDIR

The reset bench input of reset_unknown, 6 dB below the AGC target, so that
the tuner word must move by about 96 steps before the AGC locks.
"""

import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
LEVEL_DB = -6.0
CLOCKS = 100000

# With the reset window of 1,024 samples the AGC hands over only after some
# 350,000 clocks, several hours on the netlist. A window of 256 samples
# hands over within 80,000.
WINDOW_LOG2 = 8

if __name__ == "__main__":
    sys.exit(subprocess.call([
        sys.executable, os.path.join(HERE, "..", "reset_unknown", "gen.py"),
        "--level", str(LEVEL_DB), "--clocks", str(CLOCKS), "--window-log2", str(WINDOW_LOG2),
        sys.argv[1]]))
