#!/usr/bin/env python3
# =============================================================================
# gen.py : pilot passes of fading channels for the Doppler readout
# =============================================================================
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import doppler_loop  # noqa: E402

CELL_UNIT = 4096
SAMPLE_MAX = 2 ** 15 - 1
# name, mode, Doppler in Hz, C/N in dB, avg_log2, passes, skipped passes,
# pass after which the block is cleared, level steps
CASES = (
    ("static_2k_15db", "2k", 0.0, 15.0, 6, 200, (), None, False),
    ("rayleigh_2k_45hz", "2k", 45.0, 30.0, 6, 200, (), None, False),
    ("rayleigh_2k_100hz", "2k", 100.0, 30.0, 6, 200, (70,), None, False),
    ("rayleigh_2k_180hz", "2k", 180.0, 30.0, 5, 200, (), 90, False),
    ("rayleigh_8k_45hz", "8k", 45.0, 30.0, 4, 60, (), None, False),
    ("amplitude_2k", "2k", None, None, 4, 40, (), None, False),
    ("steps_2k_45hz", "2k", 45.0, 30.0, 6, 200, (), None, True),
    ("steps_2k_100hz", "2k", 100.0, 30.0, 5, 200, (), 120, True),
)
# Real pilots whose common amplitude swings over AMPLITUDE_PERIOD symbols,
# so that both coherence sums have no imaginary part
AMPLITUDE_PERIOD = 9.0
AMPLITUDE_DEPTH = 0.4


# Held in-band steps of the front end: every STEP_SPACING passes the gain
# moves by n/16 dB towards the level of the last passes, |n| <= STEP_LIMIT,
# and the descriptor carries R(-n)
STEP_SPACING = 8
STEP_LIMIT = 96


def step_ratio(sixteenths):
    return int(round(2 ** 14 * 10 ** (sixteenths / 320)))


def level_steps(pilots):
    """Stepped pilots and the gain_step and gain_inverse fields of each pass."""
    count = len(pilots)
    power = np.mean(np.abs(pilots) ** 2, axis=1)
    reference = np.mean(power)
    gain = 1.0
    level = 0
    scaled = np.array(pilots)
    steps = np.zeros(count, dtype=np.int64)
    inverses = np.zeros(count, dtype=np.int64)
    for symbol in range(count):
        if symbol >= STEP_SPACING and symbol % STEP_SPACING == 0:
            wanted = -10 * np.log10(np.mean(power[symbol - STEP_SPACING:symbol]) / reference)
            sixteenths = int(np.clip(np.round(16 * wanted) - level, -STEP_LIMIT, STEP_LIMIT))
            if sixteenths != 0:
                level += sixteenths
                gain *= step_ratio(sixteenths) / 2 ** 14
                steps[symbol] = 1
                inverses[symbol] = step_ratio(-sixteenths)
        scaled[symbol] = pilots[symbol] * gain
    return scaled, steps, inverses


def passes(name, mode, doppler, cn_db, count, seed, stepped=False):
    if doppler is None:
        pilots = doppler_loop.pilots(mode)
        signs = np.where(np.random.default_rng(seed).random(len(pilots)) < 0.5, -1, 1)
        swing = 1 + AMPLITUDE_DEPTH * np.cos(2 * np.pi * np.arange(count) / AMPLITUDE_PERIOD)
        re = np.round(np.outer(swing, signs) * CELL_UNIT * 4 / 3).astype(np.int64)
        return re, np.zeros_like(re), np.zeros(count, np.int64), np.zeros(count, np.int64)
    channel = doppler_loop.Channel(mode, 0.25, doppler, cn_db, (0, 250), count, 1, seed)
    pilots = channel.y[0] * CELL_UNIT
    steps = np.zeros(count, dtype=np.int64)
    inverses = np.zeros(count, dtype=np.int64)
    if stepped:
        pilots, steps, inverses = level_steps(pilots)
    re = np.clip(np.round(pilots.real), -SAMPLE_MAX, SAMPLE_MAX).astype(np.int64)
    im = np.clip(np.round(pilots.imag), -SAMPLE_MAX, SAMPLE_MAX).astype(np.int64)
    return re, im, steps, inverses


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "cases.txt"), "w") as handle:
        handle.write(f"{len(CASES)}\n")
        for index, (name, mode, doppler, cn_db, avg_log2, count, skipped, clear, stepped) in \
                enumerate(CASES):
            re, im, steps, inverses = passes(name, mode, doppler, cn_db, count, 11 + index,
                                             stepped)
            handle.write(f"{name} {avg_log2} {count} {re.shape[1]} "
                         f"{-1 if clear is None else clear}\n")
            for symbol in range(count):
                # The first pass has no previous symbol, as after a restart
                commit = 0 if symbol == 0 or symbol in skipped else 1
                values = " ".join(f"{r} {i}" for r, i in zip(re[symbol], im[symbol]))
                handle.write(f"{commit} {steps[symbol]} {inverses[symbol]} {values}\n")


if __name__ == "__main__":
    main()
