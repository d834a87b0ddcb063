#!/usr/bin/env python3
# =============================================================================
# check.py : pilot phase decision, running check and restart
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402


def check_scenario(outdir, index, failures):
    expected = np.load(os.path.join(outdir, f"expected_{index}.npz"))
    mode = str(expected["mode"])
    jump_at = int(expected["jump_at"])
    break_at = int(expected["break_at"])
    name = f"chest_pilot_phase_{mode}_{index}"
    types = expected["types"]
    cells = expected["cells"]
    first_phase = int(expected["first_phase"])
    symbols = int(expected["symbols"])
    seq_start = int(expected["seq_start"])
    truth = [model.transmitter_phase(first_phase, s, jump_at) for s in range(symbols)]

    energy = model.pilot_energy(cells, types)
    breaks = {0} | ({break_at} if break_at else set())
    flags, (final_ok, final_fail), failed = model.expected_flags(energy, breaks)

    # without a jump the stimulus must defeat a one-symbol decision
    if not jump_at:
        single = np.argmax(energy, axis=1)
        wrong = float(np.mean(single != np.array(truth)))
        print(f"METRIC {name}_single_symbol_wrong_fraction {wrong:.2f}")
        if wrong == 0.0:
            failures.append(f"{name}: stimulus does not defeat a one-symbol decision")
    if jump_at and not break_at and not failed:
        failures.append(f"{name}: the phase jump does not make the check fail")
    if jump_at and not break_at and not (final_ok and not final_fail):
        failures.append(f"{name}: the phase is not decided again after the jump")

    output = model.read_output(outdir, index)
    if len(output) != symbols - 3:
        failures.append(f"{name}: {len(output)} output symbols, {symbols - 3} due")
    matched = 0
    for t, symbol in enumerate(output[:len(flags)]):
        where = f"{name} output {t}"
        phase_ok, est_valid, _ = flags[t]
        if symbol["seq"] != (seq_start + t) % 256:
            failures.append(f"{where}: sequence {symbol['seq']}")
        if symbol["phase_ok"] != phase_ok:
            failures.append(f"{where}: pilot_phase_ok {symbol['phase_ok']}, expected {phase_ok}")
        if symbol["est_valid"] != est_valid:
            failures.append(f"{where}: est_valid {symbol['est_valid']}, expected {est_valid}")
        if symbol["phase_ok"]:
            if symbol["sym_idx"] == truth[t]:
                matched += 1
            else:
                failures.append(f"{where}: sym_idx {symbol['sym_idx']}, transmitter {truth[t]}")
            if not np.array_equal(symbol["type"], types[t]):
                failures.append(f"{where}: {int(np.sum(symbol['type'] != types[t]))} wrong types")
    print(f"METRIC {name}_phase_matched_symbols {matched}")

    status = model.read_status(outdir, index)
    print(f"METRIC {name}_final_ok {status['phase_ok']}")
    print(f"METRIC {name}_final_fail {status['phase_fail']}")
    if bool(status["phase_ok"]) != final_ok or bool(status["phase_fail"]) != final_fail:
        failures.append(f"{name}: status {status}, expected ok {final_ok} fail {final_fail}")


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
