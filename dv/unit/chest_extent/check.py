#!/usr/bin/env python3
# =============================================================================
# check.py : set selection, forcing, centring and requests against the model
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "chest_echo"))
import chest_model as model  # noqa: E402

QUANT_LIMIT_DB = -60.0       # storage quantization in the channel estimator
INTERP_LIMIT_DB = -50.0      # frequency interpolation inside the extent
FIRST_VALID = 7              # 4 symbols to decide, then 7 classified symbols
REQUEST_TOLERANCE = 1.0      # raw estimate and final rounding, half an LSB each


NARROW_RUN = 64              # narrower measurements in a row before the set narrows
FIRST_HELD = 3               # first symbol with an output symbol
UNITS = 2 ** 16              # centre and width in 2^-16 Nu


def count_above(width, thresholds, scale):
    return int(sum(width > int(thr) * scale for thr in thresholds))


def measured_extent(centre, span, shift, nu):
    """First edge and width of a measured extent in the rotated frame."""
    scale = UNITS // nu
    centre_m = ((int(centre) - shift) % nu) * scale
    width_m = int(span) * scale
    return ((centre_m - width_m // 2) % UNITS, width_m)


def held_schedule(expected):
    """Set and centre (None for the table's) of every output symbol, by the
    extent hold of the datasheet."""
    nu = model.NU[str(expected["mode"])]
    scale = UNITS // nu
    thresholds = expected["thresholds"]
    shift = int(expected["win_shift"])
    held = None
    run = 0
    schedule = []
    for s, (valid, centre, span, reread) in enumerate(expected["extents"]):
        if s < FIRST_HELD:
            continue
        if not valid:
            held = None
            run = 0
        elif reread:
            held = measured_extent(centre, span, shift, nu)
            run = 0
        else:
            measured = measured_extent(centre, span, shift, nu)
            width_m = measured[1]
            narrower = held is not None and (count_above(width_m, thresholds, scale)
                                             < count_above(held[1], thresholds, scale))
            if not narrower or run == NARROW_RUN - 1:
                held = measured
                run = 0
            else:
                offset = (measured[0] - held[0] + UNITS // 2) % UNITS - UNITS // 2
                low = min(0, offset)
                width = max(held[1], offset + measured[1]) - low
                if width >= UNITS // 2:
                    held = measured
                    run = 0
                else:
                    held = ((held[0] + low) % UNITS, width)
                    run += 1
        if held is None:
            unforced, centre_h = 3, None
        else:
            unforced = count_above(held[1], thresholds, scale)
            centre_h = ((held[0] + held[1] // 2) % UNITS) / UNITS
        set_index = int(expected["set_index"]) if int(expected["force"]) else unforced
        schedule.append((set_index, centre_h))
    return schedule


def read_requests(outdir, index):
    requests = {}
    with open(os.path.join(outdir, f"req_{index}.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] != "R" or len(fields) != 8:
                raise ValueError(f"unparsed line {line!r}")
            seq, addr, real, imag, first, last, sym_idx = (int(value) for value in fields[1:])
            requests.setdefault(seq, []).append((addr, real + 1j * imag, first, last, sym_idx))
    return requests


def grid_values(cells, mode, first_phase, signs, t):
    last_grid = (model.K[mode] - 1) // 3
    s = t + 3
    values = np.zeros(last_grid + 1, dtype=complex)
    for m in range(last_grid + 1):
        back = ((first_phase + s) % 4 - m % 4) % 4
        latest = s - back
        previous = latest - 4
        raw_a = cells[latest][3 * m] * 0.75 * signs[3 * m]
        raw_b = cells[previous][3 * m] * 0.75 * signs[3 * m]
        d = t - previous
        values[m] = ((4 - d) * raw_b + d * raw_a) / 4
    return values


def check_scenario(outdir, index, failures):
    expected = np.load(os.path.join(outdir, f"expected_{index}.npz"))
    mode = str(expected["mode"])
    name = f"chest_extent_{expected['name']}"
    count = model.K[mode]
    nu = model.NU[mode]
    cells = expected["cells"]
    first_phase = int(expected["first_phase"])
    symbols = int(expected["symbols"])
    seq_start = int(expected["seq_start"])
    response = expected["response"] * model.CELL_UNIT
    cp, tps, seed = model.load_lists(mode)
    signs = model.reference_signs(seed, count)

    schedule = held_schedule(expected)
    words = model.read_hex(os.path.join(outdir, "interp.hex"))
    print(f"METRIC {name}_set {schedule[-1][0]}")

    output = model.read_output(outdir, index)
    if len(output) != symbols - 3:
        failures.append(f"{name}: {len(output)} output symbols, {symbols - 3} due")
        return
    valid = [t for t in range(len(output)) if output[t]["est_valid"]]
    if valid != list(range(FIRST_VALID, symbols - 3)):
        failures.append(f"{name}: est_valid on outputs {valid}")
        return
    model_h = {}
    for setting in sorted(set(schedule[t] for t in valid), key=str):
        taps, table_centre = model.interp_set(words, setting[0])
        centre = table_centre if setting[1] is None else setting[1]
        outputs = [t for t in valid if schedule[t] == setting]
        model_h.update(model.estimate(cells, mode, first_phase, signs, taps, centre, outputs))
    changes = [t for t in valid if schedule[t][0] != schedule[valid[0]][0]]
    if changes:
        print(f"METRIC {name}_set_from_output {changes[0]}")
    quant = [model.error_db(output[t]["h"], model_h[t]) for t in valid]
    interp = [model.error_db(model_h[t], response) for t in valid]
    total = [model.error_db(output[t]["h"], response) for t in valid]
    print(f"METRIC {name}_quant_err_db {max(quant):.1f}")
    print(f"METRIC {name}_interp_err_db {max(interp):.1f}")
    print(f"METRIC {name}_total_err_db {max(total):.1f}")
    for t, error in zip(valid, quant):
        if error > QUANT_LIMIT_DB:
            failures.append(f"{name}: output {t} {error:.1f} dB from the model of set "
                            f"{schedule[t][0]}")
            break
    if (str(expected["name"]) in ("centred", "short", "short_offset", "hold")
            and max(total) > INTERP_LIMIT_DB):
        failures.append(f"{name}: total error {max(total):.1f} dB")

    # after a reading move the estimate follows the true reading at once
    rereads = [s - FIRST_HELD for s, row in enumerate(expected["extents"]) if row[3]]
    if rereads:
        after = [error for t, error in zip(valid, total) if t >= rereads[0]]
        print(f"METRIC {name}_total_after_move_err_db {max(after):.1f}")
        if max(after) > INTERP_LIMIT_DB:
            failures.append(f"{name}: total error {max(after):.1f} dB after the reading move")

    # requests on every second symbol from the first with a full history
    requests = read_requests(outdir, index)
    due = [(seq_start + s) % 256 for s in range(FIRST_VALID + 3, symbols, 2)]
    if sorted(requests) != sorted(due):
        failures.append(f"{name}: requests on seq {sorted(requests)}, due {due}")
        return
    for seq, beats in requests.items():
        s = (seq - seq_start) % 256
        grid = grid_values(cells, mode, first_phase, signs, s - 3)
        if [beat[0] for beat in beats] != list(range(grid.size)):
            failures.append(f"{name} request {seq}: addresses are not 0 to {grid.size - 1}")
            continue
        flags = [(beat[2], beat[3]) for beat in beats]
        if flags[0] != (1, 0) or flags[-1] != (0, 1) or any(f != (0, 0) for f in flags[1:-1]):
            failures.append(f"{name} request {seq}: first and last flags")
        if any(beat[4] != (first_phase + s) % 4 for beat in beats):
            failures.append(f"{name} request {seq}: sym_idx is not the phase of its symbol")
        values = np.array([beat[1] for beat in beats])
        worst = np.max(np.maximum(np.abs(values.real - grid.real),
                                  np.abs(values.imag - grid.imag)))
        if worst > REQUEST_TOLERANCE:
            failures.append(f"{name} request {seq}: {worst:.2f} LSB from the model")
    print(f"METRIC {name}_requests {len(requests)}")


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
