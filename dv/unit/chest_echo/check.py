#!/usr/bin/env python3
# =============================================================================
# check.py : estimation error, delay, flags and cell types
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chest_model as model  # noqa: E402

QUANT_LIMIT_DB = -60.0       # storage quantization in the channel estimator
INTERP_LIMIT_DB = -50.0      # frequency interpolation inside the extent
FIRST_VALID = 7              # 4 symbols to decide, then 7 classified symbols
FIRST_PHASE_OK = 1           # output t = s - 3 after the decision at the end of s = 3


def check_scenario(outdir, index, failures):
    expected = np.load(os.path.join(outdir, f"expected_{index}.npz"))
    mode = str(expected["mode"])
    name = f"chest_echo_{mode}_g{int(expected['guard'])}_{index}"
    response = expected["response"] * model.CELL_UNIT
    types = expected["types"]
    cells = expected["cells"]
    first_phase = int(expected["first_phase"])
    symbols = int(expected["symbols"])
    seq_start = int(expected["seq_start"])
    count = model.K[mode]

    # a scenario cut by a flush only has to leave whole, correct symbols before it
    output = model.read_output(outdir, index)
    if int(expected["abort"]):
        whole = int(expected["abort"]) // count - 3
        done = [symbol for symbol in output if len(symbol["carrier"]) == count]
        print(f"METRIC {name}_flushed_after_symbols {len(done)}")
        if len(done) < whole - 1:
            failures.append(f"{name}: {len(done)} whole symbols before the flush")
        for t, symbol in enumerate(output):
            if not np.array_equal(symbol["y"], cells[t][:len(symbol["y"])]):
                failures.append(f"{name} output {t}: cells are not input symbol {t}")
        return

    if len(output) != symbols - 3:
        failures.append(f"{name}: {len(output)} output symbols, {symbols - 3} due")

    cp, tps, seed = model.load_lists(mode)
    signs = model.reference_signs(seed, count)
    taps, centre = model.interp_set(model.load_interp(), int(expected["set_index"]))
    valid = [t for t in range(len(output)) if output[t]["est_valid"]]
    step = tuple(int(v) for v in expected["step"]) if "step" in expected else (0, 0, 0)
    step = step if step[0] else None
    gains = expected["gains"] if "gains" in expected else np.ones(symbols)
    model_h = model.estimate(cells, mode, first_phase, signs, taps, centre, valid, step)

    quant = []
    interp = []
    total = []
    for t, symbol in enumerate(output):
        where = f"{name} output {t}"
        if symbol["seq"] != (seq_start + t) % 256:
            failures.append(f"{where}: sequence {symbol['seq']}")
        if symbol["seq_break"] != (t == 0):
            failures.append(f"{where}: seq_break {symbol['seq_break']}")
        if len(symbol["carrier"]) != count:
            failures.append(f"{where}: {len(symbol['carrier'])} carriers")
            continue
        if not np.array_equal(symbol["y"], cells[t]):
            failures.append(f"{where}: cells are not input symbol {t}")
        if symbol["est_valid"] != (t >= FIRST_VALID):
            failures.append(f"{where}: est_valid {symbol['est_valid']}")
        if symbol["phase_ok"] != (t >= FIRST_PHASE_OK):
            failures.append(f"{where}: pilot_phase_ok {symbol['phase_ok']}")
        if symbol["phase_ok"]:
            if symbol["sym_idx"] != (first_phase + t) % 4:
                failures.append(f"{where}: sym_idx {symbol['sym_idx']}, "
                                f"transmitter {(first_phase + t) % 4}")
            if not np.array_equal(symbol["type"], types[t]):
                bad = int(np.sum(symbol["type"] != types[t]))
                failures.append(f"{where}: {bad} wrong cell types")
        if symbol["est_valid"]:
            quant.append(model.error_db(symbol["h"], model_h[t]))
            interp.append(model.error_db(model_h[t], response * gains[t]))
            total.append(model.error_db(symbol["h"], response * gains[t]))
        elif np.any(symbol["h"] != 0):
            failures.append(f"{where}: estimate not zero while invalid")

    if not quant:
        failures.append(f"{name}: no valid estimate to measure")
        return
    print(f"METRIC {name}_quant_err_db {max(quant):.1f}")
    print(f"METRIC {name}_interp_err_db {max(interp):.1f}")
    print(f"METRIC {name}_total_err_db {max(total):.1f}")
    print(f"METRIC {name}_valid_symbols {len(quant)}")
    if step is not None:
        around = [t for t in valid if t < len(output) and abs(t - step[0]) <= 3]
        print(f"METRIC {name}_step_symbols {len(around)}")
        if len(around) < 6:
            failures.append(f"{name}: {len(around)} valid symbols near the gain step")
    if max(quant) > QUANT_LIMIT_DB:
        failures.append(f"{name}: quantization error {max(quant):.1f} dB")
    if max(interp) > INTERP_LIMIT_DB:
        failures.append(f"{name}: interpolation error {max(interp):.1f} dB")
    if max(total) > INTERP_LIMIT_DB:
        failures.append(f"{name}: total error {max(total):.1f} dB")

    status = model.read_status(outdir, index)
    print(f"METRIC {name}_bus_worst_wait {status['bus_wait']}")
    if not status["phase_ok"] or status["phase_fail"] or not status["est_valid"]:
        failures.append(f"{name}: status {status}")


def main():
    outdir = sys.argv[1]
    failures = []
    with open(os.path.join(outdir, "config.txt")) as handle:
        scenarios = len([line for line in handle if line.strip()])
    if scenarios == 0:
        failures.append("no scenario")
    for index in range(scenarios):
        check_scenario(outdir, index, failures)
    for failure in failures[:30]:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
