#!/usr/bin/env python3
# =============================================================================
# gen.py : input level profile for the tuner AGC test
# =============================================================================
"""Usage: gen.py OUTDIR

Writes the antenna waveform in ADC LSBs at tuner gain GAIN_INIT (one real
number a line) and a control file. The testbench scales the waveform by the
tuner gain that the AGC has sent, 1/16 dB per step, and rounds and clips it
to 12 bits.
"""

import json
import os
import sys

import numpy as np

WINDOW_LOG2 = 10
# settle, +20 dB step, hold with -6 dB, release, after flush, tone on target
# after a restart, tone 6/16 dB low
WINDOWS = [24, 24, 10, 16, 12, 8, 24]
LEVEL_DB = [-30.0, -10.0, -16.0, -16.0, -16.0, 0.0, 0.0]   # RMS at GAIN_INIT, dB below 2048
HOLD = [0, 0, 1, 0, 0, 0, 0]
FLUSH = [0, 0, 0, 0, 1, 1, 0]

# Quarter-rate tone peaks at GAIN_INIT. Its window power is exact, so the level
# stays inside the lock band and only the locked span moves the gain.
TONE = [None, None, None, None, None, 727.5, 727.5 * 10**(-6 / 320)]
TARGET = 192                      # 12 dB below full scale
GAIN_SHIFT = 1
LOCK_BAND = 8
GAIN_INIT = 1024


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(11)
    window = 2**WINDOW_LOG2
    pieces = []
    for count, level, tone in zip(WINDOWS, LEVEL_DB, TONE):
        if tone is None:
            pieces.append(rng.normal(0, 2048 * 10**(level / 20), count * window))
        else:
            pieces.append(tone * np.tile([1.0, 0.0, -1.0, 0.0], count * window // 4))
    wave = np.concatenate(pieces)
    np.savetxt(os.path.join(outdir, "wave.txt"), wave, fmt="%.6f")
    starts = np.cumsum([0] + WINDOWS[:-1]) * window
    with open(os.path.join(outdir, "control.txt"), "w") as out:
        out.write(f"{len(wave)} {WINDOW_LOG2} {TARGET} {GAIN_SHIFT} {LOCK_BAND} {GAIN_INIT}\n")
        out.write(f"{len(WINDOWS)}\n")
        for index, start in enumerate(starts):
            out.write(f"{start} {HOLD[index]} {FLUSH[index]}\n")
    with open(os.path.join(outdir, "setup.json"), "w") as out:
        json.dump({"window_log2": WINDOW_LOG2, "windows": WINDOWS, "hold": HOLD, "flush": FLUSH,
                   "target": TARGET, "gain_shift": GAIN_SHIFT, "lock_band": LOCK_BAND,
                   "gain_init": GAIN_INIT, "starts": [int(s) for s in starts]}, out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
