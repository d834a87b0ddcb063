#!/usr/bin/env python3
# =============================================================================
# gen.py : 2K OFDM samples for the acquisition after reset
# =============================================================================
"""Usage: gen.py OUTDIR

Writes adc.hex, 12-bit ADC words of a 2K guard 1/4 QPSK 1/2 signal in an
8 MHz channel, one word a line in hex. The level is that of the tuner AGC
target at its reset value, so the AGC locks without moving the tuner.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
from model import tx  # noqa: E402

CASES = os.path.normpath(os.path.join(HERE, "..", "..", "tests", "cases"))

# Two symbols of 10,240 ADC samples cover the default active span
SYMBOLS = 2
CN_DB = 30.0
TARGET_DB = 224 / 16                     # AGC_CFG.agc_target reset value
ADC_RMS = 2048 * 10 ** (-TARGET_DB / 20)
ADC_BITS = 12


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    config = tx.TxConfig(tables_dir=CASES)
    frame = tx.transmit(config, SYMBOLS, cn_db=CN_DB, noise_seed=5, adc_rms=ADC_RMS)
    words = np.asarray(frame["samples"], dtype=np.int64) & ((1 << ADC_BITS) - 1)
    with open(os.path.join(outdir, "adc.hex"), "w") as handle:
        for word in words:
            handle.write(f"{word:03x}\n")


if __name__ == "__main__":
    main()
