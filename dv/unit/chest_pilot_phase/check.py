#!/usr/bin/env python3
# =============================================================================
# check.py : pilot phase decision, flywheel, drop and restart
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "chest_echo"))
import chest_model as model  # noqa: E402
import phase_rule  # noqa: E402


def read_phase_log(outdir, index):
    """Status (ok, fail) at the first turned cell of every symbol."""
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
    result = phase_rule.expected_flags(energy, breaks, phase_run)
    flags = result["flags"]
    final_ok, final_fail = result["final"]
    print(f"METRIC {name}_longest_disagreement_run {result['longest']}")
    summary.setdefault(kind, []).append(result["longest"])
    if result["close"]:
        failures.append(f"{name}: strong test within the guard of its threshold, ratios "
                        f"{result['close']}")

    # A steady echo at the guard must defeat a one-symbol decision
    if kind == "echo":
        single = np.argmax(energy, axis=1)
        wrong = float(np.mean(single != np.array(truth)))
        print(f"METRIC {name}_single_symbol_wrong_fraction {wrong:.2f}")
        if wrong == 0.0:
            failures.append(f"{name}: stimulus does not defeat a one-symbol decision")

    # A switched echo must stay weak evidence
    if kind == "switch" and result["ratios"]:
        strongest = max(result["ratios"])
        print(f"METRIC {name}_strongest_disagreement {strongest:.3f}")
        summary.setdefault("switch_ratio", []).append(strongest)

    # Channel changes never drop or move the phase at the reset run
    if kind in ("echo", "switch", "gain") and (result["drops"] or result["moves"]):
        failures.append(f"{name}: the model drops the phase at {result['drops']} and moves it "
                        f"at {result['moves']}")

    # A removed symbol moves the phase once in place, within phase_run
    # disagreeing symbols, and never drops it
    move = None
    if kind == "jump":
        if len(result["moves"]) != 1 or result["drops"]:
            failures.append(f"{name}: the model moves the phase at {result['moves']} and drops "
                            f"it at {result['drops']}")
        else:
            move = result["moves"][0]
            print(f"METRIC {name}_moved_after {result['longest']}")
            print(f"METRIC {name}_moved_at_symbol {move}")
            if result["longest"] > phase_run:
                failures.append(f"{name}: moved after {result['longest']} disagreeing symbols, "
                                f"phase_run {phase_run}")
        if not (final_ok and not final_fail):
            failures.append(f"{name}: the phase is not held after the move")

    # Two removed symbols give two moves
    if kind == "removed":
        if len(result["moves"]) != 2 or result["drops"]:
            failures.append(f"{name}: the model moves the phase at {result['moves']} and drops "
                            f"it at {result['drops']}")
        print(f"METRIC {name}_moved_at_symbols {' '.join(str(at) for at in result['moves'])}")

    # Winners that do not continue one phase drop it once
    drop = None
    if kind == "mixed":
        if len(result["drops"]) != 1 or result["moves"]:
            failures.append(f"{name}: the model drops the phase at {result['drops']} and moves "
                            f"it at {result['moves']}")
        else:
            drop = result["drops"][0]
            print(f"METRIC {name}_dropped_at_symbol {drop}")
        if not (final_ok and not final_fail):
            failures.append(f"{name}: the phase is not decided again after the drop")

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
    if move is not None and not all(ok and not fail for ok, fail in log[4:]):
        failures.append(f"{name}: pilot_phase_ok fell or pilot_phase_fail rose across the move")

    # Estimates return exactly seven symbols after the move
    if move is not None:
        back = [t for t in range(len(flags)) if t + 3 > move and flags[t][1]]
        first = back[0] if back else None
        print(f"METRIC {name}_est_valid_back_at_output {first}")
        if first != move + 4:
            failures.append(f"{name}: est_valid back at output {first}, expected {move + 4}")

    # Descriptors of every output symbol. While a removed symbol is
    # flywheeled the held phase is stamped, and after the move the new phase
    # is stamped on symbols without estimates, so only there may sym_idx
    # differ from the truth.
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
        elif kind in ("jump", "removed", "mixed") and (in_run or not est_valid):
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
    strongest = max(summary.get("switch_ratio", [0.0]))
    print(f"METRIC chest_pilot_phase_switch_strongest_disagreement {strongest:.3f}")
    if strongest >= phase_rule.STRONG_RATIO:
        failures.append(f"switched echo: a disagreeing winner at {strongest:.3f} of the held "
                        "phase counts as strong")
    for failure in failures[:30]:
        print(failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
