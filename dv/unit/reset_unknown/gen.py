#!/usr/bin/env python3
# =============================================================================
# gen.py : 2K OFDM input for the acquisition after reset
# =============================================================================
"""Usage: gen.py [--level DB] [--clocks N] [--window-log2 N] OUTDIR

Writes if.hex, the IF of a 2K guard 1/4 QPSK 1/2 signal in an 8 MHz channel
as the tuner delivers it at the gain word AGC_INIT, one 16-bit word a line
in 1/16 of an ADC code. The bench applies the present tuner word and rounds
to 12 bits. At --level 0 the ADC sees the tuner AGC target at its reset
value. case.txt holds the active clocks, the tuner word that brings the
signal onto the target and the AGC_CFG word that the bench writes.
"""

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", ".."))
from model import tx  # noqa: E402

CASES = os.path.normpath(os.path.join(HERE, "..", "..", "tests", "cases"))

CN_DB = 30.0
NOISE_SEED = 5
TARGET_DB = 224 / 16                     # AGC_CFG.agc_target reset value
ADC_RMS = 2048 * 10 ** (-TARGET_DB / 20)
GAIN_INIT = 0x800                        # AGC_INIT.agc_gain_init reset value
AGC_CFG = 0x040A00E0                     # AGC_CFG reset value
AGC_WINDOW_LOG2 = 10
AGC_WINDOW_SHIFT = 16
GAIN_STEPS_PER_DB = 16
SAMPLE_SPACING = 9
FRACTION_BITS = 4
WORD_BITS = 16



def transmit_if(config, symbols, rms):
    # As tx.transmit, with the IF kept to WORD_BITS
    frame = tx.build_cells(config, symbols)
    baseband = tx.ofdm_modulate(frame["cells"], config.mode, config.guard)
    rng = np.random.default_rng(NOISE_SEED)
    cell_power = np.mean(np.abs(frame["cells"]) ** 2)
    received = tx.apply_channel(baseband, rng, CN_DB, (), 0.0, config.nu, cell_power)
    return tx.baseband_to_if(received, config.bandwidth, rms, bits=WORD_BITS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--level", type=float, default=0.0,
                        help="signal level against the AGC target in dB")
    parser.add_argument("--clocks", type=int, default=100000,
                        help="active clocks of the bench")
    parser.add_argument("--window-log2", type=int, default=AGC_WINDOW_LOG2,
                        help="AGC_CFG.agc_window_log2 of the run")
    parser.add_argument("outdir")
    args = parser.parse_args()

    os.makedirs(args.outdir, exist_ok=True)
    config = tx.TxConfig(tables_dir=CASES)
    rms = ADC_RMS * 10 ** (args.level / 20) * (1 << FRACTION_BITS)
    symbol_samples = (tx.NU[config.mode] + tx.guard_samples(config.mode, config.guard)) \
        * tx.adc_over_baseband(config.bandwidth)
    symbols = math.ceil(args.clocks / SAMPLE_SPACING / symbol_samples)
    words = transmit_if(config, symbols, rms).astype(np.int64) & ((1 << WORD_BITS) - 1)
    with open(os.path.join(args.outdir, "if.hex"), "w") as handle:
        for word in words:
            handle.write(f"{word:04x}\n")

    if len(words) * SAMPLE_SPACING < args.clocks:
        sys.exit(f"{len(words)} samples are too few for {args.clocks} clocks")
    settled = GAIN_INIT - round(args.level * GAIN_STEPS_PER_DB)
    with open(os.path.join(args.outdir, "case.txt"), "w") as handle:
        agc_cfg = AGC_CFG & ~(0xF << AGC_WINDOW_SHIFT) | (args.window_log2 << AGC_WINDOW_SHIFT)
        handle.write(f"{args.clocks} {settled:03x} {agc_cfg:08x}\n")


if __name__ == "__main__":
    main()
