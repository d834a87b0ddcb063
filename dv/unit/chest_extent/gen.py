#!/usr/bin/env python3
# =============================================================================
# gen.py : coefficient set and centre from the measured extent
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "chest_echo"))
import chest_model as model  # noqa: E402

MODE = "2k"
GUARD = 4
SYMBOLS = 14
FIRST_PHASE = 2
WIN_SHIFT = 300
# 0 dB echo at 0.9 of the guard, centred on Ng/2 of the window frame
GAINS = (1.0, np.exp(1.0j))
RESET_THRESHOLDS = (32, 64, 256)
# 0 dB echo spanning Nu/64 less a sample, for set 0 of the reset thresholds
SHORT_SPAN = model.NU[MODE] // 64 - 2
# the measured centre of the last case lies this many samples off the paths'
SHORT_OFFSET = 12

# Extent hold cases on the wide channel. Each run gives its symbols another
# extent (centre, span), None for the last path alone as when the first
# fades. Hold reads it for 56 then 10 symbols, 66 in all, narrow for good.
LAST_PATH = None
NARROW_SPAN = 2
HOLD_SYMBOLS = 74
HOLD_RUNS = ((5, 61, LAST_PATH), (64, 74, LAST_PATH))
NARROW_SYMBOLS = 76
NARROW_RUNS = ((5, 76, LAST_PATH),)
# Union: a held span of 40 samples at 256 (set 1), then set-0 extents of 30
# samples that lie after it and later before it, so that each union crosses
# the set-2 threshold (256) by 14 samples
UNION_SYMBOLS = 40
UNION_RUNS = ((0, 40, (256, 40)), (5, 21, (491, 30)), (21, 40, (21, 30)))
# Reading move: two 0 dB paths 250 samples apart, first read as the alias at
# the profile period (433 samples, set 3), then over the true reading (set 2),
# flagged on the two symbols of the first profile after the move
ALIAS = "alias"
TRUE_READING = "true"
PERIOD = model.NU[MODE] / 3
SPREAD_SPAN = 250
REREAD_SYMBOLS = 30
REREAD_RUNS = ((0, 14, ALIAS), (14, 16, TRUE_READING, 1), (16, 30, TRUE_READING))

# name, interp_set, force, thresholds, extent measured, channel, centre offset,
# symbols, runs of other extents
SCENARIOS = (
    ("centred", 0, 0, RESET_THRESHOLDS, True, "wide", 0, SYMBOLS, ()),
    ("unmeasured", 2, 0, RESET_THRESHOLDS, False, "wide", 0, SYMBOLS, ()),
    ("set1", 0, 0, (100, 8191, 8191), True, "wide", 0, SYMBOLS, ()),
    ("set2", 0, 0, (100, 200, 8191), True, "wide", 0, SYMBOLS, ()),
    ("set3", 0, 0, (100, 200, 300), True, "wide", 0, SYMBOLS, ()),
    ("forced", 1, 1, (100, 200, 300), True, "wide", 0, SYMBOLS, ()),
    ("short", 0, 0, RESET_THRESHOLDS, True, "short", 0, SYMBOLS, ()),
    ("short_offset", 0, 0, RESET_THRESHOLDS, True, "short", SHORT_OFFSET, SYMBOLS, ()),
    ("hold", 0, 0, RESET_THRESHOLDS, True, "wide", 0, HOLD_SYMBOLS, HOLD_RUNS),
    ("narrow", 0, 0, RESET_THRESHOLDS, True, "wide", 0, NARROW_SYMBOLS, NARROW_RUNS),
    ("union", 0, 0, RESET_THRESHOLDS, True, "wide", 0, UNION_SYMBOLS, UNION_RUNS),
    ("reread", 0, 0, RESET_THRESHOLDS, True, "spread", 0, REREAD_SYMBOLS, REREAD_RUNS),
)


def main():
    outdir = sys.argv[1]
    model.start_scenarios(outdir)
    rng = np.random.default_rng(23)
    words = model.load_interp()
    guard_len = model.NU[MODE] // GUARD
    channels = {"wide": model.echo_paths(MODE, GUARD, 0.9, GAINS),
                "short": model.echo_paths(MODE, GUARD, SHORT_SPAN / guard_len, GAINS),
            "spread": model.echo_paths(MODE, GUARD, SPREAD_SPAN / guard_len, GAINS)}
    cp, tps, seed = model.load_lists(MODE)
    for index, scenario in enumerate(SCENARIOS):
        name, set_index, force, thresholds, measured, kind, offset, symbols, runs = scenario
        paths = channels[kind]
        span = int(round(paths[-1][1] - paths[0][1]))
        centre = int(round((paths[0][1] + paths[-1][1]) / 2)) + offset
        # the estimator sees the rotated frame, W samples before the window frame
        rotated = [(gain, delay - WIN_SHIFT) for gain, delay in paths]
        response = model.channel(MODE, rotated)
        cells, types, _ = model.transmit(rng, MODE, symbols, FIRST_PHASE, response, cp, tps, seed)
        extent = (centre, span) if measured else None
        extents = np.array([(int(measured), centre, span, 0)] * symbols)
        for first, end, run_extent, *reread in runs:
            if run_extent is LAST_PATH:
                run_extent = (int(round(paths[-1][1])), NARROW_SPAN)
            elif run_extent == ALIAS:
                run_extent = (int(round(centre - PERIOD / 2)), int(round(PERIOD - span)))
            elif run_extent == TRUE_READING:
                run_extent = (centre, span)
            extents[first:end] = (1, *run_extent, *(reread or [0]))
        if runs:
            with open(os.path.join(outdir, f"extent_{index}.txt"), "w") as handle:
                handle.writelines(f"{v} {c} {w} {r}\n" for v, c, w, r in extents)
        model.write_stimulus(outdir, index, MODE, GUARD, cells, set_index, cp, tps, seed, words,
                             seq_start=40 * index, force=force, thresholds=thresholds,
                             extent=extent, win_shift=WIN_SHIFT)
        np.savez(os.path.join(outdir, f"expected_{index}.npz"), name=name, response=response,
                 types=types, first_phase=FIRST_PHASE, symbols=symbols, cells=cells, mode=MODE,
                 guard=GUARD, guard_len=guard_len, set_index=set_index, force=force,
                 thresholds=np.array(thresholds), measured=measured, centre=centre, span=span,
                 win_shift=WIN_SHIFT, seq_start=40 * index, extents=extents)


if __name__ == "__main__":
    main()
