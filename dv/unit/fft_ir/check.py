#!/usr/bin/env python3
# =============================================================================
# check.py : read-backs against numpy, request values and schedule
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "chest_echo"))
import chest_model as model  # noqa: E402

IR_SHIFT = {"2k": 7, "8k": 9}
SQNR_LIMIT_DB = 50.0         # profile rounding floor, see the FFT datasheet
REQUEST_TOLERANCE = 1.0      # raw estimate and final rounding, half an LSB each
MIN_REQUESTS = 3
FIRST_REQUEST = 10           # first symbol with a full history: t = 7
TAP_CLOCKS = 2


def read_log(path):
    log = {key: [] for key in "WPCEBRSFI"}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] not in log:
                raise ValueError(f"unparsed line {line!r}")
            log[fields[0]].append([int(value) for value in fields[1:]])
    return log


def pilot_grid(cells, mode, first_phase, signs, t):
    """Time-interpolated pilot-grid values of output symbol t, floating point."""
    last_grid = (model.K[mode] - 1) // 3
    s = t + 3
    values = np.zeros(last_grid + 1, dtype=complex)
    for m in range(last_grid + 1):
        carrier = 3 * m
        back = ((first_phase + s) % 4 - m % 4) % 4
        latest = s - back
        previous = latest - 4
        raw_a = cells[latest][carrier] * 0.75 * signs[carrier]
        raw_b = cells[previous][carrier] * 0.75 * signs[carrier] if previous >= 0 else 0.0
        d = t - previous
        values[m] = ((4 - d) * raw_b + d * raw_a) / 4
    return values


def check_scenario(outdir, index, failures):
    expected = np.load(os.path.join(outdir, f"expected_{index}.npz"))
    mode = str(expected["mode"])
    symbols = int(expected["symbols"])
    first_phase = int(expected["first_phase"])
    signs = model.reference_signs(int(expected["seed"]), model.K[mode])
    points = model.NU[mode] // 2
    name = f"fft_ir_{mode}"
    log = read_log(os.path.join(outdir, f"log_{index}.txt"))

    # FFT carrier bins as the estimator received them, seq s is symbol s - 1
    cells = np.zeros((symbols, model.K[mode]), dtype=complex)
    for seq, carrier, real, imag in log["B"]:
        cells[seq - 1][carrier] = real + 1j * imag
    carrier_start = {seq: clock for seq, clock in log["C"]}
    carrier_end = {seq: clock for seq, clock in log["E"]}
    window_end = {seq: clock for seq, clock in log["W"]}
    pilot_start = {seq: clock for seq, clock in log["P"]}
    if len(carrier_end) != symbols:
        failures.append(f"{name}: {len(carrier_end)} carrier passes for {symbols} windows")
        return

    requests = {}
    for seq, clock, addr, real, imag in log["R"]:
        requests.setdefault(seq, []).append((clock, addr, real + 1j * imag))
    taps = {}
    for seq, clock, tap, real, imag in log["I"]:
        taps.setdefault(seq, []).append((clock, tap, real + 1j * imag))

    expected_requests = list(range(FIRST_REQUEST + 1, symbols + 1, 2))
    if sorted(requests) != expected_requests:
        failures.append(f"{name}: requests on seq {sorted(requests)}, due {expected_requests}")
    if len(requests) < MIN_REQUESTS:
        failures.append(f"{name}: {len(requests)} requests")

    sqnr = []
    for seq in sorted(requests):
        where = f"{name} request {seq}"
        beats = requests[seq]
        grid = pilot_grid(cells, mode, first_phase, signs, seq - 1 - 3)
        addrs = [addr for _, addr, _ in beats]
        if addrs != list(range(grid.size)):
            failures.append(f"{where}: addresses are not 0 to {grid.size - 1}")
            continue
        values = np.array([value for _, _, value in beats])
        worst = np.max(np.maximum(np.abs(values.real - grid.real), np.abs(values.imag - grid.imag)))
        print(f"METRIC {where}_value_error_lsb {worst:.2f}")
        if worst > REQUEST_TOLERANCE:
            failures.append(f"{where}: request value {worst:.2f} LSB from the model")

        # read-back during the next symbol's carrier pass
        if seq not in taps:
            failures.append(f"{where}: no read-back")
            continue
        read = taps[seq]
        if [tap for _, tap, _ in read] != list(range(points)):
            failures.append(f"{where}: read-back taps are not 0 to {points - 1}")
            continue
        first_clock, last_clock = read[0][0], read[-1][0]
        if seq + 1 not in carrier_start or not (carrier_start[seq + 1] < first_clock
                                                and last_clock < carrier_end[seq + 1]):
            failures.append(f"{where}: read-back outside the carrier pass of seq {seq + 1}")
        if beats[-1][0] > window_end.get(seq + 1, 0):
            failures.append(f"{where}: request still written after the next window")
        padded = np.zeros(points, dtype=complex)
        padded[:grid.size] = grid
        reference = np.fft.ifft(padded) * points / 2 ** IR_SHIFT[mode]
        hardware = np.array([value for _, _, value in read])
        error = np.sum(np.abs(hardware - reference) ** 2)
        ratio = 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(error, 1e-30))
        sqnr.append(ratio)
        peak = np.max(np.abs(reference))
        print(f"METRIC {where}_sqnr_db {ratio:.1f}")
        print(f"METRIC {where}_peak_tap {peak:.0f}")
        if ratio < SQNR_LIMIT_DB:
            failures.append(f"{where}: SQNR {ratio:.1f} dB")

        # schedule from the last beat of the next window
        start = [clock for tag, clock in log["S"] if tag == seq]
        finish = [clock for tag, clock in log["F"] if tag == seq]
        if len(start) != 1 or len(finish) != 1:
            failures.append(f"{where}: {len(start)} transform starts, {len(finish)} ends")
            continue
        base = window_end[seq + 1]
        print(f"METRIC {where}_transform_start_clocks {start[0] - base}")
        print(f"METRIC {where}_transform_end_clocks {finish[0] - base}")
        print(f"METRIC {where}_read_start_clocks {first_clock - base}")
        print(f"METRIC {where}_read_end_clocks {last_clock + TAP_CLOCKS - base}")
        print(f"METRIC {where}_carrier_end_clocks {carrier_end[seq + 1] - base}")

    # the symbol transform takes as long with or without an inverse transform
    latency = {seq - 0: pilot_start[seq] - window_end[seq] for seq in pilot_start}
    if len(set(latency.values())) != 1:
        failures.append(f"{name}: symbol transform times {sorted(set(latency.values()))}")
    print(f"METRIC {name}_window_to_pre_pass_clocks {max(latency.values())}")
    if sqnr:
        print(f"METRIC {name}_worst_sqnr_db {min(sqnr):.1f}")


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
