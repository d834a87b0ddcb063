#!/usr/bin/env python3
# =============================================================================
# check.py : estimate against the model on cells turned back by their bend
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "chest_echo"))
import chest_model as model  # noqa: E402

MODE = "2k"
SET_INDEX = 3
SEQ_START = 30
FIRST_VALID = 7
QUANT_LIMIT_DB = -55.0
TRUE_MARGIN_DB = 0.5


def main():
    outdir = sys.argv[1]
    failures = []
    expected = np.load(os.path.join(outdir, "expected_0.npz"))
    cells = expected["cells"]
    common = expected["common"]
    bend = expected["bend"]
    responses = expected["responses"] * model.CELL_UNIT
    first_phase = int(expected["first_phase"])
    symbols, count = cells.shape
    print(f"METRIC chest_common_phase_swing_deg {expected['swing'].max():.1f}")

    output = model.read_output(outdir, 0)
    if len(output) != symbols - 3:
        failures.append(f"{len(output)} output symbols, {symbols - 3} due")
    valid = [t for t in range(len(output)) if output[t]["est_valid"]]
    if valid != list(range(FIRST_VALID, len(output))):
        failures.append(f"est_valid on outputs {valid}")

    # The model interpolates the cells turned back by their bend and turns the
    # estimate by -b_t. The rotated-frame estimate is what a unit blind to the
    # bend forms.
    cp, tps, seed = model.load_lists(MODE)
    signs = model.reference_signs(seed, count)
    taps, centre = model.interp_set(model.load_interp(), SET_INDEX)
    received = cells * np.exp(2j * np.pi * bend)[:, None]
    turned = model.estimate(received, MODE, first_phase, signs, taps, centre, valid)
    blind = model.estimate(cells, MODE, first_phase, signs, taps, centre, valid)

    worst = worst_blind = -np.inf
    for t in valid:
        symbol = output[t]
        if symbol["seq"] != (SEQ_START + t) % 256:
            failures.append(f"output {t}: sequence {symbol['seq']}")
        if len(symbol["h"]) != count:
            failures.append(f"output {t}: {len(symbol['h'])} carriers")
            continue
        if not np.array_equal(symbol["y"], cells[t]):
            failures.append(f"output {t}: cells are not input symbol {t}")
        model_h = turned[t] * np.exp(-2j * np.pi * bend[t])
        truth = responses[t] * np.exp(-2j * np.pi * common[t])
        quant = model.error_db(symbol["h"], model_h)
        block_true = model.error_db(symbol["h"], truth)
        model_true = model.error_db(model_h, truth)
        blind_true = model.error_db(blind[t], truth)
        blind_quant = model.error_db(blind[t], model_h)
        worst = max(worst, quant)
        worst_blind = max(worst_blind, blind_quant)
        print(f"METRIC chest_common_phase_output {t} quant {quant:.1f} true block {block_true:.1f} "
              f"model {model_true:.1f} rotated_frame {blind_true:.1f} dB")
        if quant > QUANT_LIMIT_DB:
            failures.append(f"output {t}: estimate {quant:.1f} dB off the model")
        if block_true > model_true + TRUE_MARGIN_DB:
            failures.append(f"output {t}: estimate error {block_true:.1f} dB against the "
                            f"model's {model_true:.1f} dB")
    print(f"METRIC chest_common_phase_quant_err_db {worst:.1f} limit {QUANT_LIMIT_DB:.1f}")
    print(f"METRIC chest_common_phase_rotated_frame_err_db {worst_blind:.1f}")

    # The stimulus must tell the two frames apart
    if worst_blind <= QUANT_LIMIT_DB:
        failures.append(f"rotated-frame estimate within {worst_blind:.1f} dB of the model")

    for failure in failures[:30]:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
