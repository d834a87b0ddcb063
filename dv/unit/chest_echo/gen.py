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
# cells sent before a flush cuts the scenario (0 runs it to the end)
SCENARIOS = (
    ("2k", 4, 8, 0, 3, 120, 5 * 1705 + 700),
    ("2k", 4, 15, 2, 3, 201, 0),
    ("8k", 4, 14, 1, 3, 250, 0),
    ("2k", 8, 14, 3, 2, 17, 0),
)
GAINS = (1.0, 0.8 * np.exp(1.0j), 0.6 * np.exp(2.2j))


def main():
    outdir = sys.argv[1]
    model.start_scenarios(outdir)
    rng = np.random.default_rng(5)
    words = model.load_interp()
    for index, (mode, guard, symbols, phase, set_index, seq_start, abort) in enumerate(SCENARIOS):
        paths = model.echo_paths(mode, guard, 0.9, GAINS)
        response = model.channel(mode, paths)
        cp, tps, seed = model.load_lists(mode)
        cells, types, _ = model.transmit(rng, mode, symbols, phase, response, cp, tps, seed)
        model.write_stimulus(outdir, index, mode, guard, cells, set_index, cp, tps, seed, words,
                             seq_start, abort, 0, force=1)
        np.savez(os.path.join(outdir, f"expected_{index}.npz"), response=response, types=types,
                 first_phase=phase, symbols=symbols, set_index=set_index, seq_start=seq_start,
                 cells=cells, mode=mode, guard=guard, abort=abort)


if __name__ == "__main__":
    main()
