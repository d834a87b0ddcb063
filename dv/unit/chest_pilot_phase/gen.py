#!/usr/bin/env python3
# =============================================================================
# gen.py : pilot phase under a 0 dB echo at the guard, a phase jump, a break
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402

# mode, symbols, transmitter phase of the first symbol, first seq, echo spread
# as a fraction of the guard, symbol before which the transmitter skips one,
# symbol that carries a sequence break
SCENARIOS = (
    ("2k", 12, 1, 90, 1.0, 0, 0),
    ("8k", 10, 3, 3, 1.0, 0, 0),
    ("2k", 16, 0, 60, 1.0, 7, 0),
    ("2k", 18, 2, 30, 0.5, 7, 7),
)
GUARD = 4
SET_INDEX = 2


def main():
    outdir = sys.argv[1]
    model.start_scenarios(outdir)
    rng = np.random.default_rng(9)
    words = model.load_interp()
    for index, (mode, symbols, phase, seq_start, spread, jump_at, break_at) in enumerate(SCENARIOS):
        paths = model.echo_paths(mode, GUARD, spread, (1.0, 1.0))
        response = model.channel(mode, paths)
        cp, tps, seed = model.load_lists(mode)
        cells, types, _ = model.transmit(rng, mode, symbols, phase, response, cp, tps, seed,
                                         jump_at)
        model.write_stimulus(outdir, index, mode, GUARD, cells, SET_INDEX, cp, tps, seed, words,
                             seq_start, 0, break_at)
        np.savez(os.path.join(outdir, f"expected_{index}.npz"), response=response, types=types,
                 first_phase=phase, symbols=symbols, seq_start=seq_start, cells=cells, mode=mode,
                 jump_at=jump_at, break_at=break_at)


if __name__ == "__main__":
    main()
