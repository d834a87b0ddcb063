#!/usr/bin/env python3
# =============================================================================
# gen.py : static echoes within 0.9 of the guard, noiseless, 2K and 8K
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chest_model as model  # noqa: E402

# mode, guard, symbols, transmitter phase of the first symbol, set, first seq,
# cells sent before a flush cuts the scenario (0 runs it to the end), the
# first symbol of a gain step of STEP_LEVEL/16 dB (0 for none) and the level
# of the received signal against the unit channel
SCENARIOS = (
    ("2k", 4, 8, 0, 3, 120, 5 * 1705 + 700, 0, 1.0),
    ("2k", 4, 15, 2, 3, 201, 0, 0, 1.0),
    ("8k", 4, 14, 1, 3, 250, 0, 0, 1.0),
    ("2k", 8, 14, 3, 2, 17, 0, 0, 1.0),
    ("2k", 4, 17, 1, 3, 90, 0, 10, 1.0),
    # pilots past half full scale
    ("2k", 4, 12, 2, 3, 44, 0, 0, 3.0),
)
STEP_LEVEL = 8
GAINS = (1.0, 0.8 * np.exp(1.0j), 0.6 * np.exp(2.2j))


def main():
    outdir = sys.argv[1]
    model.start_scenarios(outdir)
    rng = np.random.default_rng(5)
    words = model.load_interp()
    for index, (mode, guard, symbols, phase, set_index, seq_start, abort,
                step_at, level) in enumerate(SCENARIOS):
        paths = model.echo_paths(mode, guard, 0.9, GAINS)
        response = model.channel(mode, paths)
        cp, tps, seed = model.load_lists(mode)
        # The front end's step ratio and its inverse, each rounded to 2^-14
        ratio = int(round(2**14 * 10**(STEP_LEVEL / 320)))
        inverse = int(round(2**14 * 10**(-STEP_LEVEL / 320)))
        gains = [level * (ratio / 2**14 if 0 < step_at <= symbol else 1.0)
                 for symbol in range(symbols)]
        cells, types, _ = model.transmit(rng, mode, symbols, phase, response, cp, tps, seed,
                                         gains=gains)
        if step_at:
            model.write_gain_step(outdir, index, (step_at, ratio, inverse))
        model.write_stimulus(outdir, index, mode, guard, cells, set_index, cp, tps, seed, words,
                             seq_start, abort, 0, force=1)
        np.savez(os.path.join(outdir, f"expected_{index}.npz"), response=response, types=types,
                 first_phase=phase, symbols=symbols, set_index=set_index, seq_start=seq_start,
                 cells=cells, mode=mode, guard=guard, abort=abort, gains=gains,
                 step=(step_at, ratio, inverse))


if __name__ == "__main__":
    main()
