#!/usr/bin/env python3
# =============================================================================
# gen.py : transmitted cells for the demapper and decoder chain test
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
DV = os.path.normpath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, DV)

from model.common import NMAX, PUNCTURE  # noqa: E402
from model.tables import read_hex  # noqa: E402
from model.tx import bit_interleave, conv_encode, map_cells, puncture, symbol_interleave  # noqa: E402

SEED = 3
SYMBOLS = 4
CONSTELLATION = "64qam"
RATE = "7/8"
WIDTH = 6
TRACE_LENGTH = 248
DECODE_LENGTH = 64


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cases = os.path.join(DV, "tests", "cases")
    hq = read_hex(os.path.join(cases, "hq_2k.hex"))
    perm = read_hex(os.path.join(cases, "perm_64qam.hex"))

    # Transmitter of the team model, 2K, 64-QAM, rate 7/8
    x_row, y_row = PUNCTURE[RATE]
    coded_per_symbol = NMAX["2k"] * WIDTH
    info_per_symbol = coded_per_symbol * len(x_row) // (sum(x_row) + sum(y_row))
    bits = rng.integers(0, 2, SYMBOLS * info_per_symbol).astype(np.uint8)
    x, y = conv_encode(bits)
    serial = puncture(x, y, RATE)
    words = bit_interleave(serial, perm, WIDTH).reshape(SYMBOLS, NMAX["2k"], WIDTH)

    with open(os.path.join(outdir, "beats.hex"), "w") as handle:
        for symbol in range(SYMBOLS):
            cells = map_cells(symbol_interleave(words[symbol], hq, symbol), CONSTELLATION)
            csi = rng.integers(24, 200, NMAX["2k"])
            z = np.round(cells * 4096.0)
            for k in range(NMAX["2k"]):
                handle.write(f"{int(z[k].real) & 0xFFFF:04x} {int(z[k].imag) & 0xFFFF:04x} "
                             f"{int(csi[k]):02x}\n")

    # The last symbol stays in the deinterleaver, and the decoder emits whole
    # traces of the run formed by the symbols read out.
    steps = (SYMBOLS - 1) * info_per_symbol
    decoded = DECODE_LENGTH * ((steps - TRACE_LENGTH) // DECODE_LENGTH + 1)
    with open(os.path.join(outdir, "expected_bits.txt"), "w") as handle:
        for index in range(decoded):
            handle.write(f"{int(bits[index])}\n")
    with open(os.path.join(outdir, "summary.txt"), "w") as handle:
        handle.write(f"{SYMBOLS} {steps} {decoded}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
