#!/usr/bin/env python3
# =============================================================================
# decision_bias.py : excess of decision-directed MER in AWGN, by constellation
# =============================================================================

import numpy as np

CONSTELLATIONS = (("QPSK", 2, 2.0), ("16-QAM", 4, 10.0), ("64-QAM", 8, 42.0))
MER_DB = (18, 19, 20, 22, 25, 30, 40)
CELLS = 400_000


def decide(values, side, norm):
    scaled = values * np.sqrt(norm)
    index = np.clip(np.round((scaled + side - 1) / 2), 0, side - 1)
    return (2 * index - (side - 1)) / np.sqrt(norm)


def main():
    rng = np.random.default_rng(1)
    print("MER (dB)  " + "  ".join(f"{mer:6d}" for mer in MER_DB))
    for name, side, norm in CONSTELLATIONS:
        levels = np.arange(-(side - 1), side, 2)
        row = []
        for mer in MER_DB:
            sent = (rng.choice(levels, CELLS) + 1j * rng.choice(levels, CELLS)) / np.sqrt(norm)
            sigma = np.sqrt(10 ** (-mer / 10) / 2)
            received = sent + sigma * (rng.standard_normal(CELLS) + 1j * rng.standard_normal(CELLS))
            decided = decide(received.real, side, norm) + 1j * decide(received.imag, side, norm)
            true_db = 10 * np.log10(np.sum(np.abs(sent) ** 2) / np.sum(np.abs(received - sent) ** 2))
            decided_db = 10 * np.log10(np.sum(np.abs(decided) ** 2) / np.sum(np.abs(received - decided) ** 2))
            row.append(decided_db - true_db)
        print(f"{name:8s}  " + "  ".join(f"{value:6.3f}" for value in row))


if __name__ == "__main__":
    main()
