#!/usr/bin/env python3
# =============================================================================
# gen.py : two fading paths with the tracking unit's common phase taken off
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "chest_echo"))
import chest_model as model  # noqa: E402

MODE = "2k"
GUARD = 4
SYMBOLS = 40
FIRST_PHASE = 1
SET_INDEX = 3
SEQ_START = 30

# Two paths 256 samples apart, each a sum of sinusoids with Doppler shifts
# in cycles per symbol (99 Hz in 2K guard 1/4 is 0.0277). The first path
# fades deeply near symbol 20, where the power-weighted common phase turns by
# up to 30 degrees a symbol, as in the faded symbols of the block's 99 Hz run.
DELAYS = (128.0, 384.0)
TONES = (
    ((1.0, 0.0277, 0.0), (0.9, -0.0277, 4.0)),
    ((0.3, 0.0150, 0.0),),
)
# The stimulus is only useful while its common phase bends hard
MIN_SWING_DEG = 10.0
# Leak of the smooth phase's rate, tracking unit datasheet section 4.4
RATE_LEAK = 3


def path_gains(symbol):
    return [sum(a * np.exp(2j * np.pi * f * symbol + 1j * p) for a, f, p in tones)
            for tones in TONES]


def main():
    outdir = sys.argv[1]
    model.start_scenarios(outdir)
    rng = np.random.default_rng(29)
    words = model.load_interp()
    cp, tps, seed = model.load_lists(MODE)

    # Cells as received, each symbol with its own channel
    received = np.zeros((SYMBOLS, model.K[MODE]), dtype=complex)
    responses = np.zeros_like(received)
    types = np.zeros(received.shape, dtype=np.int64)
    for symbol in range(SYMBOLS):
        gains = path_gains(symbol)
        paths = [(g / np.sqrt(1.9), d) for g, d in zip(gains, DELAYS)]
        responses[symbol] = model.channel(MODE, paths)
        cells, kinds, _ = model.transmit(rng, MODE, 1, (FIRST_PHASE + symbol) % 4,
                                         responses[symbol], cp, tps, seed)
        received[symbol] = cells[0]
        types[symbol] = kinds[0]

    # Common phase of the tracking unit: the accumulated angle of the summed
    # continual-pilot products of consecutive symbols
    # and the smooth phase, which turns by the angle of the leaked sum of the
    # pass before. The estimator is given the bend between the two.
    common = np.zeros(SYMBOLS)
    smooth = np.zeros(SYMBOLS)
    leaked = 0.0
    rate = 0.0
    for symbol in range(1, SYMBOLS):
        product = np.sum(received[symbol][cp] * np.conj(received[symbol - 1][cp]))
        common[symbol] = common[symbol - 1] + np.angle(product) / (2 * np.pi)
        smooth[symbol] = smooth[symbol - 1] + rate
        leaked += (product - leaked) / 2**RATE_LEAK
        rate = np.angle(leaked) / (2 * np.pi)
    words_common = np.round(common * 65536).astype(np.int64) % 65536
    words_bend = np.round((common - smooth) * 65536).astype(np.int64) % 65536
    common_turns = words_common / 65536.0
    bend_turns = words_bend / 65536.0
    swing = np.abs(np.degrees(2 * np.pi * ((np.diff(common, 2) + 0.5) % 1.0 - 0.5)))
    if swing.max() < MIN_SWING_DEG:
        raise SystemExit(f"common phase bends by {swing.max():.1f} deg at most")

    # What the tracking unit delivers: every cell turned by -c_s
    delivered = received * np.exp(-2j * np.pi * common_turns)[:, None]
    delivered = np.clip(np.round(delivered.real), -32768, 32767) + \
        1j * np.clip(np.round(delivered.imag), -32768, 32767)

    model.write_stimulus(outdir, 0, MODE, GUARD, delivered, SET_INDEX, cp, tps, seed, words,
                         SEQ_START, 0, 0, force=1)
    with open(os.path.join(outdir, "common_0.txt"), "w") as handle:
        handle.writelines(f"{int(word)}\n" for word in words_bend)
    np.savez(os.path.join(outdir, "expected_0.npz"), responses=responses, types=types,
             cells=delivered, common=common_turns, bend=bend_turns, swing=swing,
             first_phase=FIRST_PHASE)


if __name__ == "__main__":
    main()
