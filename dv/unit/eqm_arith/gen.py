#!/usr/bin/env python3
# =============================================================================
# gen.py : equalizer stimulus, channel estimates with extreme values
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402

# mode, est_valid, flush before the symbol
SYMBOLS = (
    ("2k", 0, 0),
    ("2k", 1, 0),
    ("2k", 1, 0),
    ("2k", 1, 0),
    ("2k", 1, 1),
    ("2k", 1, 0),
    ("8k", 1, 0),
)
SEQ_START = 40


def symbol_channel(rng, mode, valid):
    count = model.K[mode]
    if not valid:
        return np.zeros(count, dtype=complex), np.zeros(0, dtype=np.int64)
    paths = [(1.0, 0.0),
             (0.7 * np.exp(2j * np.pi * rng.random()), rng.uniform(10, 0.2 * model.NU[mode])),
             (0.4 * np.exp(2j * np.pi * rng.random()), rng.uniform(10, 0.2 * model.NU[mode]))]
    response = model.channel(mode, paths) * model.CELL_UNIT * rng.uniform(0.5, 2.0)
    response = np.round(response.real) + 1j * np.round(response.imag)
    # extremes: zero, tiny and full-scale estimates
    spots = rng.choice(count, 60, replace=False)
    response[spots[:6]] = 0
    response[spots[6:30]] = (rng.integers(-20, 21, 24) + 1j * rng.integers(-20, 21, 24))
    response[spots[30:40]] = (rng.choice([-32768, 32767], 10) + 1j * rng.integers(-32768, 32768, 10))
    response[spots[40:60]] = (rng.integers(-32768, 32768, 20) + 1j * rng.integers(-32768, 32768, 20))
    return response, spots[6:16]


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(21)
    levels = np.array([-7, -5, -3, -1, 1, 3, 5, 7]) / np.sqrt(42.0)

    words = []
    records = []
    with open(os.path.join(outdir, "symbols.txt"), "w") as handle:
        for index, (mode, valid, flush) in enumerate(SYMBOLS):
            count = model.K[mode]
            cp, tps, _ = model.load_lists(mode)
            types = model.cell_types(mode, index % 4, cp, tps)
            # a symbol that ends on a data cell, and one that ends on a TPS cell
            if index == 2:
                types[-1] = model.CELL_DATA
            if index == 5:
                types[-1] = model.CELL_TPS
            response, noisy = symbol_channel(rng, mode, valid)
            data = rng.choice(levels, count) + 1j * rng.choice(levels, count)
            received = response * data
            # noise on tiny estimates drives z into saturation
            received[noisy] = rng.integers(-3000, 3001, len(noisy)) + 1j * rng.integers(-3000, 3001, len(noisy))
            y = (np.clip(np.round(received.real), -32768, 32767)
                 + 1j * np.clip(np.round(received.imag), -32768, 32767))
            handle.write(f"{1 if mode == '8k' else 0} {count} {(SEQ_START + index) % 256} "
                         f"{valid} {flush}\n")
            for carrier in range(count):
                fields = (int(types[carrier]), int(y[carrier].real), int(y[carrier].imag),
                          int(response[carrier].real), int(response[carrier].imag))
                word = fields[0]
                for value in fields[1:]:
                    word = (word << 16) | (value & 0xFFFF)
                words.append(word)
            records.append({"types": types, "y": y, "h": response, "flush": flush, "valid": valid})

    with open(os.path.join(outdir, "beats.hex"), "w") as handle:
        for word in words:
            handle.write(f"{word:018x}\n")
    np.save(os.path.join(outdir, "expected.npy"), np.array(records, dtype=object),
            allow_pickle=True)


if __name__ == "__main__":
    main()
