#!/usr/bin/env python3
# =============================================================================
# check.py : pilot phase decision, flywheel, drop and restart
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402


def read_phase_log(outdir, index):
    """Status (ok, fail) at the first cell of every symbol."""
    log = []
    with open(os.path.join(outdir, f"phase_{index}.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] != "P" or len(fields) != 4 or int(fields[1]) != len(log):
                raise ValueError(f"unparsed line {line!r}")
            log.append((bool(int(fields[2])), bool(int(fields[3]))))
    return log


def check_scenario(outdir, index, failures, summary):
    expected = np.load(os.path.join(outdir, f"expected_{index}.npz"))
    name = f"chest_pilot_phase_{expected['name']}"
    kind = str(expected["name"]).split("_")[1]
    types = expected["types"]
    cells = expected["cells"]
    symbols = int(expected["symbols"])
    seq_start = int(expected["seq_start"])
    break_at = int(expected["break_at"])
    phase_run = int(expected["phase_run"])
    truth = [int(value) for value in expected["truth"]]

    energy = model.pilot_energy(cells, types)
    breaks = {0} | ({break_at} if break_at else set())
    result = model.expected_flags(energy, breaks, phase_run)
    flags = result["flags"]
    final_ok, final_fail = result["final"]
    print(f"METRIC {name}_longest_disagreement_run {result['longest']}")
    summary.setdefault(kind, []).append(result["longest"])

    # A steady echo at the guard must defeat a one-symbol decision
    if kind == "echo":
        single = np.argmax(energy, axis=1)
        wrong = float(np.mean(single != np.array(truth)))
        print(f"METRIC {name}_single_symbol_wrong_fraction {wrong:.2f}")
        if wrong == 0.0:
            failures.append(f"{name}: stimulus does not defeat a one-symbol decision")

    # Channel changes never drop the phase at the reset run
    if kind in ("echo", "switch", "gain") and result["failed"]:
        failures.append(f"{name}: the model drops the phase at decisions {result['drops']}")

    # A true phase change is dropped once, after exactly phase_run disagreeing
    # decisions, and decided again
    drop = None
    if kind == "jump":
        if len(result["drops"]) != 1:
            failures.append(f"{name}: the model drops the phase at {result['drops']}")
        else:
            drop = result["drops"][0]
            if result["longest"] != phase_run:
                failures.append(f"{name}: dropped after {result['longest']} disagreeing "
                                f"decisions, phase_run {phase_run}")
            print(f"METRIC {name}_dropped_after {result['longest']}")
        if not (final_ok and not final_fail):
            failures.append(f"{name}: the phase is not decided again after the jump")

    # Status at the start of every symbol against the model
    log = read_phase_log(outdir, index)
    if len(log) != symbols:
        failures.append(f"{name}: {len(log)} status samples, {symbols} due")
    for s, (state, want) in enumerate(zip(log, result["status"])):
        if state != want:
            failures.append(f"{name} symbol {s}: ok, fail {state}, expected {want}")
    if drop is not None and len(log) > drop + 1:
        rise = next((s for s, (_, fail) in enumerate(log) if fail), None)
        if rise != drop + 1:
            failures.append(f"{name}: pilot_phase_fail first seen at symbol {rise}, "
                            f"expected {drop + 1}")

    # Descriptors of every output symbol. While a true jump is flywheeled the
    # held phase is stamped, so only there may sym_idx differ from the truth.
    output = model.read_output(outdir, index)
    if len(output) != symbols - 3:
        failures.append(f"{name}: {len(output)} output symbols, {symbols - 3} due")
    matched = held = 0
    for t, symbol in enumerate(output[:len(flags)]):
        where = f"{name} output {t}"
        phase_ok, est_valid, phase, in_run = flags[t]
        if symbol["seq"] != (seq_start + t) % 256:
            failures.append(f"{where}: sequence {symbol['seq']}")
        if symbol["phase_ok"] != phase_ok:
            failures.append(f"{where}: pilot_phase_ok {symbol['phase_ok']}, expected {phase_ok}")
        if symbol["est_valid"] != est_valid:
            failures.append(f"{where}: est_valid {symbol['est_valid']}, expected {est_valid}")
        if not symbol["phase_ok"]:
            continue
        if symbol["sym_idx"] != phase:
            failures.append(f"{where}: sym_idx {symbol['sym_idx']}, model {phase}")
        if symbol["sym_idx"] == truth[t]:
            matched += 1
        elif kind == "jump" and in_run:
            held += 1
        else:
            failures.append(f"{where}: sym_idx {symbol['sym_idx']}, transmitter {truth[t]}")
        if symbol["sym_idx"] == truth[t] and not np.array_equal(symbol["type"], types[t]):
            failures.append(f"{where}: {int(np.sum(symbol['type'] != types[t]))} wrong types")
    print(f"METRIC {name}_phase_matched_symbols {matched}")
    if held:
        print(f"METRIC {name}_held_phase_symbols {held}")

    # Outside a jump or a break every output symbol after the first carries
    # the phase. The first leaves before the first decision.
    if kind in ("echo", "switch", "gain") and matched != symbols - 4:
        failures.append(f"{name}: {matched} of {symbols - 4} output symbols after the first "
                        "carry the phase")

    status = model.read_status(outdir, index)
    print(f"METRIC {name}_final_ok {status['phase_ok']}")
    print(f"METRIC {name}_final_fail {status['phase_fail']}")
    if bool(status["phase_ok"]) != final_ok or bool(status["phase_fail"]) != final_fail:
        failures.append(f"{name}: status {status}, expected ok {final_ok} fail {final_fail}")


def main():
    outdir = sys.argv[1]
    failures = []
    summary = {}
    with open(os.path.join(outdir, "config.txt")) as handle:
        scenarios = len([line for line in handle if line.strip()])
    if scenarios == 0:
        failures.append("no scenario")
    for index in range(scenarios):
        try:
            check_scenario(outdir, index, failures, summary)
        except (OSError, ValueError, KeyError) as error:
            failures.append(f"scenario {index}: {error}")

    # The switched echo must outvote the right phase somewhere, or the cases
    # would not test the flywheel
    longest = max(summary.get("switch", [0]))
    print(f"METRIC chest_pilot_phase_switch_longest_run {longest}")
    if longest < 2:
        failures.append(f"switched echo: longest disagreement run {longest}, 2 expected")
    for failure in failures[:30]:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
