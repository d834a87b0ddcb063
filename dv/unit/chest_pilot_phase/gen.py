#!/usr/bin/env python3
# =============================================================================
# gen.py : pilot phase under echoes, switched paths, gain steps and jumps
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402

# Steady channels: mode, symbols, transmitter phase of the first symbol, first
# seq, echo spread as a fraction of the guard (0 for a flat channel), symbol
# before which the transmitter skips one, symbol that carries a sequence
# break, phase_run
STEADY = (
    ("2k", 12, 1, 90, 1.0, 0, 0, 4),
    ("8k", 10, 3, 3, 1.0, 0, 0, 4),
    ("2k", 20, 0, 60, 1.0, 7, 0, 4),
    ("2k", 18, 2, 30, 0.5, 7, 7, 4),
    ("2k", 20, 1, 120, 1.0, 7, 0, 2),
    ("2k", 22, 3, 200, 1.0, 7, 0, 6),
    ("8k", 19, 2, 10, 1.0, 7, 0, 4),
    ("2k", 18, 0, 40, 1.0, 7, 0, 3),
    ("2k", 18, 1, 70, 0.0, 7, 0, 4),
)

# Phase steps of the transmitter from symbol REMOVAL_AT on: kind, name, first
# phase, first seq, phase_run, steps. A step of 2 follows a removed symbol and a step
# of 0 a repeated one. Two removals three symbols apart give two moves. Two
# removals and a repeat, twice, give winners that do not continue one phase,
# which drops the phase.
REMOVAL_AT = 7
REMOVALS = (
    ("removed", "twice", 3, 150, 4, (2, 1, 1, 2)),
    ("mixed", "repeat", 1, 180, 4, (2, 2, 0, 2, 2, 0)),
)
REMOVAL_SYMBOLS = 20

# A 0 dB echo at the guard length (Nu/4) switched on or off before SWITCH_AT.
# The first phases 0 to 3 put the switch on each of the four symbol phases.
SWITCH_AT = 6
SWITCH_SYMBOLS = 14

# Flat channel with a 20 dB gain step: name, amplitude of each symbol
STEP_AT = 6
STEP_SYMBOLS = 12
GAIN_STEPS = (
    ("up", lambda s: 1.0 if s >= STEP_AT else 0.1),
    ("down", lambda s: 0.1 if s >= STEP_AT else 1.0),
    ("dip", lambda s: 0.1 if s == STEP_AT else 1.0),
)

GUARD = 4
SET_INDEX = 2


def write(outdir, index, words, mode, cells, types, cp, tps, seed, seq_start, break_at,
          phase_run, truth, name, response):
    model.write_stimulus(outdir, index, mode, GUARD, cells, SET_INDEX, cp, tps, seed, words,
                         seq_start, 0, break_at)
    with open(os.path.join(outdir, f"phase_run_{index}.txt"), "w") as handle:
        handle.write(f"{phase_run}\n")
    np.savez(os.path.join(outdir, f"expected_{index}.npz"), response=response, types=types,
             cells=cells, mode=mode, symbols=cells.shape[0], seq_start=seq_start,
             break_at=break_at, phase_run=phase_run, truth=np.array(truth), name=name)


def main():
    outdir = sys.argv[1]
    model.start_scenarios(outdir)
    rng = np.random.default_rng(9)
    words = model.load_interp()
    index = 0

    for mode, symbols, phase, seq_start, spread, jump_at, break_at, phase_run in STEADY:
        paths = model.echo_paths(mode, GUARD, spread, (1.0, 1.0))
        response = model.channel(mode, paths)
        cp, tps, seed = model.load_lists(mode)
        cells, types, _ = model.transmit(rng, mode, symbols, phase, response, cp, tps, seed,
                                         jump_at)
        truth = [model.transmitter_phase(phase, s, jump_at) for s in range(symbols)]
        kind = "jump" if jump_at and not break_at else ("break" if break_at else "echo")
        write(outdir, index, words, mode, cells, types, cp, tps, seed, seq_start, break_at,
              phase_run, truth, f"{mode}_{kind}_{index}", response)
        index += 1

    mode = "2k"
    cp, tps, seed = model.load_lists(mode)
    response = model.channel(mode, model.echo_paths(mode, GUARD, 1.0, (1.0, 1.0)))
    for kind, name, phase, seq_start, phase_run, steps in REMOVALS:
        truth = [phase]
        for s in range(1, REMOVAL_SYMBOLS):
            step = steps[s - REMOVAL_AT] if 0 <= s - REMOVAL_AT < len(steps) else 1
            truth.append((truth[-1] + step) % 4)
        symbols = [model.transmit(rng, mode, 1, value, response, cp, tps, seed)
                   for value in truth]
        cells = np.concatenate([cells for cells, _, _ in symbols])
        types = np.concatenate([types for _, types, _ in symbols])
        write(outdir, index, words, mode, cells, types, cp, tps, seed, seq_start, 0, phase_run,
              truth, f"{mode}_{kind}_{name}_{index}", response)
        index += 1

    # The main path keeps its gain, so the switch adds or removes the echo only
    mode = "2k"
    cp, tps, seed = model.load_lists(mode)
    guard_len = model.NU[mode] / GUARD
    single = model.channel(mode, [(1.0, 0.0)])
    double = model.channel(mode, [(1.0, 0.0), (1.0, guard_len)])
    for switch in ("on", "off"):
        before, after = (single, double) if switch == "on" else (double, single)
        for phase in range(4):
            cells_before, types, _ = model.transmit(rng, mode, SWITCH_SYMBOLS, phase, before, cp,
                                                    tps, seed)
            cells_after, _, _ = model.transmit(rng, mode, SWITCH_SYMBOLS, phase, after, cp, tps,
                                               seed)
            cells = np.concatenate((cells_before[:SWITCH_AT], cells_after[SWITCH_AT:]))
            truth = [model.transmitter_phase(phase, s) for s in range(SWITCH_SYMBOLS)]
            at_phase = truth[SWITCH_AT]
            write(outdir, index, words, mode, cells, types, cp, tps, seed, 16 * index, 0, 4,
                  truth, f"2k_switch_{switch}_phase{at_phase}_{index}", after)
            index += 1

    for name, gain in GAIN_STEPS:
        phase = index % 4
        gains = [gain(s) for s in range(STEP_SYMBOLS)]
        cells, types, _ = model.transmit(rng, mode, STEP_SYMBOLS, phase, single, cp, tps, seed,
                                         0, gains)
        truth = [model.transmitter_phase(phase, s) for s in range(STEP_SYMBOLS)]
        write(outdir, index, words, mode, cells, types, cp, tps, seed, 16 * index, 0, 4,
              truth, f"2k_gain_{name}_{index}", single)
        index += 1


if __name__ == "__main__":
    main()
