#!/usr/bin/env python3
# =============================================================================
# check.py : FFT bins against numpy, SQNR and cycle budgets
# =============================================================================

import os
import sys

import numpy as np

NU = {0: 2048, 1: 8192}
K = {0: 1705, 1: 6817}
NAMES = {0: "2k", 1: "8k"}
SQNR_MIN_DB = 60.0
EDGE_ERROR_MAX = 8.0
TRANSFORM_MAX = {0: 8000, 1: 30000}
PREPASS_MAX = {(0, 0): 500, (1, 0): 1500, (0, 1): 1600, (1, 1): 6100}
FULL_SCALE = 32767


def sqnr_db(reference, measured):
    noise = np.sum(np.abs(measured - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    if noise == 0:
        return 200.0
    return 10.0 * np.log10(signal / noise)


def main():
    outdir = sys.argv[1]
    failures = []

    def fail(text):
        failures.append(text)
        print(f"FAIL {text}")

    expected = np.load(os.path.join(outdir, "expected.npz"))
    modes = {}
    with open(os.path.join(outdir, "plan.txt")) as handle:
        for index, line in enumerate(handle):
            fields = line.split()
            if fields[0] == "window":
                modes[index] = (int(fields[1]), int(fields[4]), int(fields[5]))

    content = {}
    with open(os.path.join(outdir, "content.txt")) as handle:
        for line in handle:
            index, kind = line.split()
            content[int(index)] = kind

    pilots = {}
    carriers = {}
    with open(os.path.join(outdir, "bins.txt")) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 5:
                fail(f"bins.txt line {number}: cannot parse {line.strip()!r}")
                continue
            index, pass_bit, carrier = int(fields[0]), int(fields[1]), int(fields[2])
            value = complex(int(fields[3]), int(fields[4]))
            target = carriers if pass_bit == 1 else pilots
            target.setdefault(index, []).append((carrier, value))

    emitted = [index for index, (_, _, emit) in modes.items() if emit == 1]
    if not emitted:
        fail("plan emits no symbol")
    worst = {}
    for index in emitted:
        mode = modes[index][0]
        # Bins saturate at the 16-bit limit
        exact = expected[f"window{index}"]
        reference = (np.clip(exact.real, -FULL_SCALE, FULL_SCALE)
                     + 1j * np.clip(exact.imag, -FULL_SCALE, FULL_SCALE))
        beats = carriers.get(index, [])
        if len(beats) != K[mode]:
            fail(f"window {index}: {len(beats)} carriers, expected {K[mode]}")
            continue
        order = np.array([carrier for carrier, _ in beats])
        if np.any(order != np.arange(K[mode])):
            fail(f"window {index}: carriers out of order")
            continue
        measured = np.array([value for _, value in beats])
        bins = (np.arange(K[mode]) - (K[mode] - 1) // 2) % NU[mode]
        quality = sqnr_db(reference[bins], measured)
        kind = content.get(index, "symbol")
        print(f"METRIC sqnr_{NAMES[mode]}_{kind}_window{index}_db {quality:.2f}")
        worst[mode] = min(worst.get(mode, 1000.0), quality)

        carrier_rms = np.sqrt(np.mean(np.abs(measured) ** 2))
        print(f"METRIC carrier_rms_{NAMES[mode]}_{kind}_window{index} {carrier_rms:.1f}")

        # Pre-pass bins are the same words, including the widened neighbours
        pilot_beats = pilots.get(index, [])
        if not pilot_beats:
            fail(f"window {index}: no pre-pass")
            continue
        pilot_carriers = np.array([carrier for carrier, _ in pilot_beats])
        pilot_values = np.array([value for _, value in pilot_beats])
        pilot_bins = (pilot_carriers - (K[mode] - 1) // 2) % NU[mode]
        # A tone leaves only rounding noise on the pilot bins
        if kind != "tone":
            pilot_quality = sqnr_db(reference[pilot_bins], pilot_values)
            print(f"METRIC prepass_sqnr_{NAMES[mode]}_{kind}_window{index}_db {pilot_quality:.2f}")
        inside = (pilot_carriers >= 0) & (pilot_carriers < K[mode])
        if np.any(pilot_values[inside] != measured[pilot_carriers[inside]]):
            fail(f"window {index}: pre-pass bins differ from the carrier pass")
        outside = ~inside
        if np.any(outside):
            edge_error = np.max(np.abs(pilot_values[outside] - reference[pilot_bins[outside]]))
            print(f"METRIC prepass_edge_error_{NAMES[mode]}_window{index} {edge_error:.2f}")
            if edge_error > EDGE_ERROR_MAX:
                fail(f"window {index}: widened bin off by {edge_error:.2f}")

    for mode, quality in worst.items():
        print(f"METRIC sqnr_{NAMES[mode]}_db {quality:.2f}")
        if quality < SQNR_MIN_DB:
            fail(f"{NAMES[mode]} SQNR {quality:.2f} dB below {SQNR_MIN_DB} dB")

    timing = []
    with open(os.path.join(outdir, "timing.txt")) as handle:
        for line in handle:
            timing.append([int(field) for field in line.split()])
    if len(timing) != len(emitted):
        fail(f"timing.txt holds {len(timing)} symbols, expected {len(emitted)}")
    for index, mode, wide, last_beat, first_pilot, last_pilot, first_carrier in timing:
        transform = first_pilot - last_beat
        prepass = last_pilot - first_pilot + 2
        label = f"{NAMES[mode]}{'_wide' if wide else ''}"
        print(f"METRIC transform_clocks_{label}_window{index} {transform}")
        print(f"METRIC prepass_clocks_{label}_window{index} {prepass}")
        ready = first_carrier - last_beat
        print(f"METRIC first_carrier_clocks_{label}_window{index} {ready}")
        if ready > TRANSFORM_MAX[mode] + PREPASS_MAX[(mode, wide)]:
            fail(f"window {index}: first carrier {ready} clocks after the window")
        if transform > TRANSFORM_MAX[mode]:
            fail(f"window {index}: transform {transform} clocks, limit {TRANSFORM_MAX[mode]}")
        if prepass > PREPASS_MAX[(mode, wide)]:
            fail(f"window {index}: pre-pass {prepass} clocks, limit {PREPASS_MAX[(mode, wide)]}")

    if failures:
        print(f"{len(failures)} checks failed")
        sys.exit(1)
    print("all checks passed")


if __name__ == "__main__":
    main()
