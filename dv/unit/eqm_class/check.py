#!/usr/bin/env python3
# =============================================================================
# check.py : CSI class sums and corrected readouts against their models
# =============================================================================

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "eqm_mer"))
import scheme  # noqa: E402
from check import CELL_DATA, CONST_CODE, LOG_LIMIT, NOISE_REL, SCALE_ONE  # noqa: E402
from check import cell_terms, clamp_db, read_tagged  # noqa: E402

CSI_UNIT = 64
CSI_TOLERANCE = 0.01         # CSI within 1 + 1 % of the value, datasheet section 4
TARGET_DB = 0.3              # readout against the received signal, 20 to 40 dB C/N
TARGET_CONST = "64qam"
TARGET_CN = (20.0, 25.0, 30.0, 40.0)


def expected_csi(h, previous_mean):
    magnitude = np.abs(h.astype(np.complex128))
    if previous_mean is None or previous_mean == 0:
        return np.full(magnitude.shape, float(CSI_UNIT))
    return np.minimum(255.0, CSI_UNIT * magnitude / previous_mean)


def in_range(value, low, high, slack):
    if low - slack <= value <= high + slack:
        return 0.0
    return value - low if value < low else value - high


def main():
    outdir = sys.argv[1]
    setup = np.load(os.path.join(outdir, "expected.npy"), allow_pickle=True)[0]
    records = setup["records"]
    window_size = 2 ** setup["avg_log2"]
    gains = scheme.gain_tables()
    eq = read_tagged(os.path.join(outdir, "eq.txt"), ("Q",))["Q"]
    status = read_tagged(os.path.join(outdir, "status.txt"), ("S",))["S"]
    dumps = read_tagged(os.path.join(outdir, "classes.txt"), ("A", "W"))
    failures = []

    def fail(text):
        if len(failures) < 40:
            failures.append(text)

    # -------------------------------------------------------------------------
    # Class of every cell and the class sums of each symbol
    # -------------------------------------------------------------------------
    at = 0
    previous_mean = None
    csi_worst = 0.0
    cells_per_class = {}
    measured = []
    for record in records:
        types = record["types"]
        data = np.flatnonzero(types == CELL_DATA)
        rows = eq[at:at + len(data)]
        at += len(data)
        if len(rows) != len(data):
            fail(f"symbol {record['index']}: {len(rows)} equalized cells for {len(data)}")
            return finish(failures)
        csi = np.array([row[7] for row in rows])
        expected = expected_csi(record["h"][data], previous_mean)
        deviation = np.abs(csi - expected) / (1 + CSI_TOLERANCE * expected)
        csi_worst = max(csi_worst, float(np.max(deviation)))
        if np.any(deviation > 1):
            fail(f"symbol {record['index']}: CSI {csi[np.argmax(deviation)]} against "
                 f"{expected[np.argmax(deviation)]:.2f} from the profile")
        previous_mean = float(np.mean(np.abs(record["h"][data].astype(np.complex128))))
        if not record["valid"]:
            continue
        z = {int(carrier): (row[3], row[4]) for carrier, row in zip(data, rows)}
        y = np.stack([record["y"].real, record["y"].imag], axis=1).astype(np.int64)
        h = np.stack([record["h"].real, record["h"].imag], axis=1).astype(np.int64)
        signals = [0] * scheme.CLASSES
        errors = [0] * scheme.CLASSES
        for carrier, value in zip(data, csi):
            index = scheme.cell_class(int(value))
            cell = cell_terms(z[int(carrier)], tuple(y[carrier]), tuple(h[carrier]), record["const"])
            signals[index] += cell[0]
            errors[index] += cell[1]
            key = (record.get("channel", "flat"), index)
            cells_per_class[key] = cells_per_class.get(key, 0) + 1

        # MER and noise of the received signal against the channel itself
        channel = record["response"][data] * record["sent"][data]
        noise = np.abs(record["y"][data] / 4096.0 - channel) ** 2
        measured.append(dict(record=record, signals=signals, errors=errors, cells=len(data),
                             wanted=float(np.sum(np.abs(channel) ** 2)), noise=float(np.sum(noise))))
    if at != len(eq):
        fail(f"{len(eq) - at} equalized cells beyond the stimulus")

    symbol_dumps = dumps["A"]
    if len(symbol_dumps) != scheme.CLASSES * len(measured):
        fail(f"{len(symbol_dumps)} symbol class lines for {len(measured)} measured symbols")
        return finish(failures)
    for number, entry in enumerate(measured):
        block = symbol_dumps[number * scheme.CLASSES:(number + 1) * scheme.CLASSES]
        for index, (dumped_index, signal, error) in enumerate(block):
            if (dumped_index, signal, error) != (index, entry["signals"][index], entry["errors"][index]):
                fail(f"symbol {entry['record']['index']} class {index}: sums {signal} {error}, "
                     f"model {entry['signals'][index]} {entry['errors'][index]}")

    windows = [measured[start:start + window_size]
               for start in range(0, len(measured) - window_size + 1, window_size)]
    window_dumps = dumps["W"]
    if len(window_dumps) != scheme.CLASSES * len(windows):
        fail(f"{len(window_dumps)} window class lines for {len(windows)} windows")
        return finish(failures)
    for number, window in enumerate(windows):
        block = window_dumps[number * scheme.CLASSES:(number + 1) * scheme.CLASSES]
        for index, (_, signal, error) in enumerate(block):
            model_signal = sum(entry["signals"][index] for entry in window)
            model_error = sum(entry["errors"][index] for entry in window)
            if (signal, error) != (model_signal, model_error):
                fail(f"window {number} class {index}: sums {signal} {error}, "
                     f"model {model_signal} {model_error}")

    # every class holds cells through the notched channel
    empty = [index for index in range(scheme.CLASSES) if not cells_per_class.get(("notch", index))]
    if empty:
        fail(f"classes {empty} hold no cell through the notched channel")
    print("  cells per class, notched channel: "
          + " ".join(str(cells_per_class.get(("notch", index), 0)) for index in range(scheme.CLASSES)))

    # -------------------------------------------------------------------------
    # Readouts against the model of the scheme and against the channel
    # -------------------------------------------------------------------------
    noise_db = setup["noise_db"]
    noise_scale = setup["noise_scale"]
    status_of = {line[0]: line for line in status}
    worst = {"symbol": 0.0, "average": 0.0}
    targets = []
    for entry in measured:
        record = entry["record"]
        line = status_of.get(record["seq"])
        if line is None:
            fail(f"symbol {record['index']}: no status")
            continue
        correction = record["corrections"][CONST_CODE[record["const"]]] + noise_db[record["est_set"]]
        model = scheme.readout(entry["signals"], entry["errors"], record["const"], True, gains, LOG_LIMIT)
        error = in_range(line[2], clamp_db(model["low"] + correction), clamp_db(model["high"] + correction),
                         LOG_LIMIT)
        worst["symbol"] = max(worst["symbol"], abs(error))
        if error:
            fail(f"symbol {record['index']}: MER_SYMBOL {line[2]}, model "
                 f"{model['low'] + correction:.2f} to {model['high'] + correction:.2f}")

    for window in windows:
        record = window[-1]["record"]
        line = status_of.get(record["seq"])
        if line is None:
            continue
        signals = [sum(entry["signals"][index] for entry in window) for index in range(scheme.CLASSES)]
        errors = [sum(entry["errors"][index] for entry in window) for index in range(scheme.CLASSES)]
        cells = sum(entry["cells"] for entry in window)
        correction = record["corrections"][CONST_CODE[record["const"]]] + noise_db[record["est_set"]]
        model = scheme.readout(signals, errors, record["const"], True, gains, LOG_LIMIT)
        average_valid, average_db, noise_var = line[3], line[4], line[7]
        error = in_range(average_db, clamp_db(model["low"] + correction),
                         clamp_db(model["high"] + correction), LOG_LIMIT)
        worst["average"] = max(worst["average"], abs(error))
        if not average_valid or error:
            fail(f"window ending at symbol {record['index']}: MER_AVERAGE {average_db}, model "
                 f"{model['low'] + correction:.2f} to {model['high'] + correction:.2f}")
        factor = noise_scale[record["est_set"]] / (SCALE_ONE * cells)
        low, high = model["error_low"] * factor, model["error_high"] * factor
        if not low - 0.5 - NOISE_REL * low <= noise_var <= high + 0.5 + NOISE_REL * high:
            fail(f"window ending at symbol {record['index']}: NOISE_VAR {noise_var}, "
                 f"model {low:.1f} to {high:.1f}")

        # set 0 removes the stimulus' own estimate noise, so the readouts
        # give the received signal's MER and noise
        true_db = 10 * math.log10(sum(entry["wanted"] for entry in window)
                                  / sum(entry["noise"] for entry in window))
        true_noise = sum(entry["noise"] for entry in window) / cells * 4096.0 ** 2
        total_signal, total_error = sum(signals), sum(errors)
        single = scheme.db256(total_signal, total_error) / 256.0
        readout_db = average_db / 256.0
        difference = readout_db - true_db
        noise_difference = 10 * math.log10(max(noise_var, 1) / true_noise)
        channel = record.get("channel", "flat")
        print(f"  {record['const']:6s} {record['cn']:4.0f} dB {channel:5s}: readout {readout_db:6.2f} dB, "
              f"received {true_db:6.2f} dB, difference {difference:+.3f} dB, NOISE_VAR "
              f"{noise_difference:+.3f} dB, raw {single:6.2f} dB")
        if record["const"] == TARGET_CONST and record["cn"] in TARGET_CN:
            targets.append((record["cn"], channel, difference, noise_difference))
            if abs(difference) > TARGET_DB or abs(noise_difference) > TARGET_DB:
                fail(f"{record['const']} {record['cn']:.0f} dB C/N {channel}: readout {difference:+.3f} dB "
                     f"and NOISE_VAR {noise_difference:+.3f} dB from the received signal")

    print(f"METRIC eqm_class_csi_worst {csi_worst:.3f}")
    print(f"METRIC eqm_class_symbol_worst_lsb {worst['symbol']:.3f}")
    print(f"METRIC eqm_class_average_worst_lsb {worst['average']:.3f}")
    for cn, channel, difference, noise_difference in targets:
        print(f"METRIC eqm_class_received_{channel}_{int(cn)}db {difference:+.3f} noise {noise_difference:+.3f}")
    return finish(failures)


def finish(failures):
    for text in failures:
        print(f"FAIL {text}")
    print("check failed" if failures else "check passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
