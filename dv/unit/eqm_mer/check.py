#!/usr/bin/env python3
# =============================================================================
# check.py : measurement readouts against an integer and a float model
# =============================================================================

import math
import os
import sys

import numpy as np
from scipy.special import ndtr

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "eqm_class"))
import scheme  # noqa: E402

CELL_DATA, CELL_SCATTERED = 0, 1
CONST_CODE = {"qpsk": 0, "16qam": 1, "64qam": 2}
LEVELS = {"qpsk": (2896,), "16qam": (1295, 3886), "64qam": (632, 1896, 3160, 4424)}
EDGES = {"qpsk": (), "16qam": (2591,), "64qam": (1265, 2529, 3793)}
DB_MAX = 32767
NOT_MEASURED = 0x80000000
CAR_SUM_MAX = 2 ** 30 - 1
LOG_LIMIT = 0.6              # LSB of 1/256 dB, datasheet section 6.3
BIAS_LIMIT = LOG_LIMIT + 0.5  # and the rounding of the bias table, section 6.4
CLASS_LIMIT = LOG_LIMIT      # class readouts against the range of their model, section 6.9
BIAS_BIN = 16                # 1/16 dB bins of the raw MER
BIAS_BINS = (96, 511)        # first and last bin, 6 to 32 dB
TARGET_CN = (20.0, 25.0, 30.0, 40.0)
AXIS_LEVELS = {"qpsk": 2, "16qam": 4, "64qam": 8}
TARGET_DB = 0.3              # customer's agreement with the model, 20 to 40 dB C/N
NOISE_REL = 1e-4
CARRIER_WAIT = 15
SCALE_ONE = 2 ** 15          # NOISE_VAR factor of 1, section 6.8
CAPTURE_WAIT = 3
CAPTURE_WORDS = 4096
SYMBOLS_PER_FRAME = 68
FILL_BASE = 4099             # pulse within 4,099 - n + r clocks of the last beat, section 6.7
PIPELINE = 27                # estimate to z, section 5


def read_tagged(path, tags):
    rows = {tag: [] for tag in tags}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] not in rows:
                raise ValueError(f"unparsed line {line!r} in {path}")
            rows[fields[0]].append([int(field) for field in fields[1:]])
    return rows


def sat16(value):
    return max(-32768, min(32767, value))


def decide(value, const):
    magnitude = abs(value)
    level = LEVELS[const][0]
    for step, edge in enumerate(EDGES[const]):
        if magnitude >= edge:
            level = LEVELS[const][step + 1]
    return -level if value < 0 else level


def cell_terms(z, y, h, const):
    """Integer model of one data cell: signal, error and per-carrier term."""
    d = (decide(z[0], const), decide(z[1], const))
    hd_re = h[0] * d[0] - h[1] * d[1]
    hd_im = h[0] * d[1] + h[1] * d[0]
    p = (sat16((hd_re + 2048) >> 12), sat16((hd_im + 2048) >> 12))
    e = (sat16(y[0] - p[0]), sat16(y[1] - p[1]))
    ez = (sat16(z[0] - d[0]), sat16(z[1] - d[1]))
    term = (ez[0] ** 2 + ez[1] ** 2 + 2) >> 2
    return p[0] ** 2 + p[1] ** 2, e[0] ** 2 + e[1] ** 2, term


def db256(num, den):
    if den == 0:
        return float(DB_MAX)
    if num == 0:
        return float(-DB_MAX)
    return 2560.0 * math.log10(num / den)


def clamp_db(value):
    return max(-DB_MAX, min(DB_MAX, value))


# -----------------------------------------------------------------------------
# Decision bias in AWGN, from the Gaussian moments of each decision region
# -----------------------------------------------------------------------------
def decided_mer(side, sigma):
    """10 log10(E d^2 / E (r - d)^2) on one axis of unit-power levels."""
    step = math.sqrt(1.5 / (side * side - 1))
    levels = [(2 * index - (side - 1)) * step for index in range(side)]
    edges = [-np.inf] + [(levels[k] + levels[k + 1]) / 2 for k in range(side - 1)] + [np.inf]
    signal = np.zeros_like(sigma)
    error = np.zeros_like(sigma)

    def density(t):
        return np.where(np.isfinite(t), np.exp(-np.minimum(t * t, 1e4) / 2) / math.sqrt(2 * math.pi), 0.0)

    def t_density(t):
        return np.where(np.isfinite(t), np.nan_to_num(t) * density(t), 0.0)

    for sent in levels:
        for region, level in enumerate(levels):
            low = (edges[region] - sent) / sigma
            high = (edges[region + 1] - sent) / sigma
            mass = ndtr(high) - ndtr(low)
            first = density(low) - density(high)
            second = mass - (t_density(high) - t_density(low))
            offset = sent - level
            error += (sigma * sigma * second + 2 * offset * sigma * first + offset * offset * mass) / side
            signal += level * level * mass / side
    return 10 * np.log10(signal / error)


def bias_table():
    """Bias in 1/256 dB at the centre of every bin, per constellation."""
    bins = np.arange(BIAS_BINS[0], BIAS_BINS[1] + 1)
    centre = (bins + 0.5) * BIAS_BIN / 256
    table = {}
    for const, side in AXIS_LEVELS.items():
        low = np.full(len(bins), -12.0)
        high = np.full(len(bins), 3.0)
        for _ in range(70):
            middle = (low + high) / 2
            above = decided_mer(side, np.exp(middle)) > centre
            low = np.where(above, middle, low)
            high = np.where(above, high, middle)
        sigma = np.exp((low + high) / 2)
        true_db = 10 * np.log10(1 / (2 * sigma * sigma))
        table[const] = dict(zip(bins.tolist(), (256 * (centre - true_db)).tolist()))
    return table


def bias_candidates(table, const, exact):
    """Bias of every bin the readout's raw MER may fall in, given the exact
    ratio and the dB path's error."""
    found = set()
    for edge in (-LOG_LIMIT, LOG_LIMIT):
        raw = exact + edge
        index = math.floor(raw / BIAS_BIN) if abs(raw) < DB_MAX else (BIAS_BINS[1] if raw > 0 else BIAS_BINS[0])
        found.add(min(BIAS_BINS[1], max(BIAS_BINS[0], index)))
    return [table[const][index] for index in sorted(found)]


def main():
    outdir = sys.argv[1]
    setup = np.load(os.path.join(outdir, "expected.npy"), allow_pickle=True)[0]
    records = setup["records"]
    recommended = tuple(setup["recommended"])
    bias = bias_table()
    gains = scheme.gain_tables()
    eq = read_tagged(os.path.join(outdir, "eq.txt"), ("Q",))["Q"]
    status = read_tagged(os.path.join(outdir, "status.txt"), ("S",))["S"]
    reads = read_tagged(os.path.join(outdir, "reads.txt"), ("B", "C", "P", "F", "E"))
    timing = read_tagged(os.path.join(outdir, "capture.txt"), ("L", "T", "K"))
    failures = []
    metrics = []

    def fail(text):
        if len(failures) < 40:
            failures.append(text)

    # reads grouped by the symbol they follow
    blocks = {}
    block = {"B": [], "C": [], "P": [], "F": []}
    with open(os.path.join(outdir, "reads.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "E":
                blocks[int(fields[1])] = block
                block = {"B": [], "C": [], "P": [], "F": []}
            else:
                block[fields[0]].append([int(field) for field in fields[1:]])
    if len(status) != len(records):
        fail(f"{len(status)} status lines for {len(records)} symbols")

    # -------------------------------------------------------------------------
    # Per-symbol model, equalized cells and descriptors
    # -------------------------------------------------------------------------
    at = 0
    per_symbol = []
    ref_seq = (records[0]["seq"] + setup["frame_from"] - 1 - records[0]["index"]) % 256
    for record in records:
        types = record["types"]
        data = np.flatnonzero(types == CELL_DATA)
        rows = eq[at:at + len(data)]
        at += len(data)
        if len(rows) != len(data):
            fail(f"symbol {record['index']}: {len(rows)} equalized cells for {len(data)}")
            per_symbol.append(None)
            continue
        frame = record["index"] >= setup["frame_from"]
        expected_idx = ((setup["frame_idx"] + (record["seq"] - ref_seq) % 256) % SYMBOLS_PER_FRAME
                        if frame else record["seq"] % 4)
        for row in rows:
            if row[0] != record["seq"] or row[5] != expected_idx or row[6] != int(frame):
                fail(f"symbol {record['index']}: descriptor seq {row[0]} idx {row[5]} sync {row[6]},"
                     f" expected {record['seq']} {expected_idx} {int(frame)}")
                break
        z = np.zeros((len(types), 2), dtype=np.int64)
        z[data] = [(row[3], row[4]) for row in rows]
        y = np.stack([record["y"].real, record["y"].imag], axis=1).astype(np.int64)
        h = np.stack([record["h"].real, record["h"].imag], axis=1).astype(np.int64)
        signal = error = 0
        terms = np.zeros(len(types), dtype=np.int64)
        class_signal = [0] * scheme.CLASSES
        class_error = [0] * scheme.CLASSES
        csi = dict(zip(data.tolist(), (row[7] for row in rows)))
        for carrier in data:
            cell = cell_terms(tuple(z[carrier]), tuple(y[carrier]), tuple(h[carrier]), record["const"])
            signal += cell[0]
            error += cell[1]
            terms[carrier] = cell[2]
            if record["valid"]:
                index = scheme.cell_class(csi[carrier])
                class_signal[index] += cell[0]
                class_error[index] += cell[1]
        # MER against the transmitted cells, weighted by |H|^2, after the
        # estimate and of the received signal itself
        estimate = record["h"][data] / 4096.0
        reference = estimate * record["sent"][data]
        model_db = 10 * math.log10(np.sum(np.abs(reference) ** 2)
                                   / np.sum(np.abs(record["y"][data] / 4096.0 - reference) ** 2))
        channel = record["response"][data] * record["sent"][data]
        signal_db = 10 * math.log10(np.sum(np.abs(channel) ** 2)
                                    / np.sum(np.abs(record["y"][data] / 4096.0 - channel) ** 2))
        per_symbol.append(dict(signal=signal, error=error, cells=len(data), terms=terms,
                               class_signal=class_signal, class_error=class_error,
                               model_db=model_db, signal_db=signal_db))
    if at != len(eq):
        fail(f"{len(eq) - at} equalized cells beyond the stimulus")

    # -------------------------------------------------------------------------
    # MER_SYMBOL, sums, average and noise variance
    # -------------------------------------------------------------------------
    log_worst = {"raw": 0.0, "bias": 0.0}
    noise_db = [value for value in setup["noise_db"]]
    noise_scale = [value for value in setup["noise_scale"]]
    target = {}
    received = {}
    model_mer = {}
    window = []
    last_average = None
    previous = None
    for record, model, line in zip(records, per_symbol, status):
        if model is None:
            continue
        if record.get("flush"):
            window = []
            last_average = None
        seq, symbol_valid, symbol_db, average_valid, average_db, signal_sum, error_sum, noise_var = line[:8]
        correction = record["corrections"][CONST_CODE[record["const"]]] + noise_db[record["est_set"]]
        name = f"symbol {record['index']}"
        if seq != record["seq"]:
            fail(f"{name}: status of seq {seq}")
            continue
        if not record["valid"]:
            before = previous[1:8] if previous is not None else [0] * 7
            if line[1:8] != before:
                fail(f"{name}: a symbol with est_valid low changed the results")
            previous = line
            continue
        previous = line
        if not symbol_valid:
            fail(f"{name}: MER_SYMBOL not valid")
            continue
        if signal_sum != min(model["signal"] >> 12, 2 ** 32 - 1):
            fail(f"{name}: MER_SIGNAL {signal_sum}, model {model['signal'] >> 12}")
        if error_sum != min(model["error"] >> 12, 2 ** 32 - 1):
            fail(f"{name}: MER_ERROR {error_sum}, model {model['error'] >> 12}")
        exact = db256(model["signal"], model["error"])
        if record["decision"]:
            classes = scheme.readout(model["class_signal"], model["class_error"], record["const"],
                                     True, gains, LOG_LIMIT)
            options = [clamp_db(classes["low"] + correction), clamp_db(classes["high"] + correction)]
            if options[0] <= symbol_db <= options[1]:
                options = [float(symbol_db)]
            limit = CLASS_LIMIT
        else:
            options = [clamp_db(exact + correction)]
            limit = LOG_LIMIT
        log_error = min((symbol_db - option for option in options), key=abs)
        worst_key = "bias" if record["decision"] else "raw"
        log_worst[worst_key] = max(log_worst[worst_key], abs(log_error))
        if abs(log_error) > limit:
            fail(f"{name}: MER_SYMBOL {symbol_db}, model {', '.join(f'{option:.2f}' for option in options)}"
                 f" (1/256 dB, decision bias {'on' if record['decision'] else 'off'})")
        # the estimate noise correction is taken back for the agreement with
        # the MER after the estimate, and kept for that of the received signal
        agreement = (symbol_db - noise_db[record["est_set"]]) / 256.0 - model["model_db"]
        setting = "recommended" if tuple(record["corrections"]) == recommended else "other"
        setting += "" if record["decision"] else ", bias off"
        setting += f", set {record['est_set']}"
        key = (record["const"], record["cn"], record.get("channel", "flat"), setting)
        target.setdefault(key, []).append(agreement)
        model_mer.setdefault(key, []).append(model["model_db"])
        if record["est_set"] == 0:
            received.setdefault(key, []).append(symbol_db / 256.0 - model["signal_db"])

        window.append(model)
        if len(window) == 2 ** setup["avg_log2"]:
            total_signal = sum(entry["signal"] for entry in window)
            total_error = sum(entry["error"] for entry in window)
            cells = sum(entry["cells"] for entry in window)
            class_signal = [sum(entry["class_signal"][index] for entry in window)
                            for index in range(scheme.CLASSES)]
            class_error = [sum(entry["class_error"][index] for entry in window)
                           for index in range(scheme.CLASSES)]
            classes = scheme.readout(class_signal, class_error, record["const"],
                                     bool(record["decision"]), gains, LOG_LIMIT)
            options = [clamp_db(classes["low"] + correction), clamp_db(classes["high"] + correction)]
            factor = noise_scale[record["est_set"]] / (SCALE_ONE * cells)
            noise_range = (classes["error_low"] * factor, classes["error_high"] * factor)
            last_average = (options, noise_range, limit)
            window = []
        if last_average is not None:
            low, high = last_average[0]
            average_error = 0.0 if low <= average_db <= high else min(average_db - low, average_db - high,
                                                                      key=abs)
            if not average_valid or abs(average_error) > last_average[2]:
                fail(f"{name}: MER_AVERAGE {average_db} valid {average_valid},"
                     f" model {low:.2f} to {high:.2f}")
            low, high = last_average[1]
            if not low - 0.5 - NOISE_REL * low <= noise_var <= high + 0.5 + NOISE_REL * high:
                fail(f"{name}: NOISE_VAR {noise_var}, model {low:.1f} to {high:.1f}")
        elif average_valid:
            fail(f"{name}: MER_AVERAGE valid before a window completed")

    metrics.append(("eqm_log_worst_lsb", log_worst["raw"]))
    metrics.append(("eqm_bias_worst_lsb", log_worst["bias"]))
    for cn in TARGET_CN:
        worst = max((abs(value) for (const, level, channel, setting), values in target.items()
                     if level == cn and channel == "flat" and setting.startswith("recommended, set")
                     for value in values),
                    default=float("nan"))
        metrics.append((f"eqm_mer_error_{int(cn)}db", worst))
        if not worst <= TARGET_DB:
            fail(f"MER at {cn:.0f} dB C/N differs from the model by {worst:.3f} dB")
        # set 0 holds the stimulus' own estimate noise, so the readout is that
        # of the received signal
        worst = max((abs(value) for (const, level, channel, setting), values in received.items()
                     if level == cn and channel == "flat" and setting == "recommended, set 0"
                     for value in values),
                    default=float("nan"))
        metrics.append((f"eqm_mer_signal_error_{int(cn)}db", worst))
        if not worst <= TARGET_DB:
            fail(f"MER at {cn:.0f} dB C/N differs from that of the received signal by {worst:.3f} dB")
    for key, values in sorted(target.items()):
        const, cn, channel, setting = key
        print(f"  {const:6s} {cn:4.0f} dB {channel:5s}: model MER {np.mean(model_mer[key]):6.2f} dB,"
              f" readout minus model {np.mean(values):+.3f} dB (worst {max(values, key=abs):+.3f}), {setting}")
        if key in received:
            print(f"  {'':6s} {'':4s}    {'':5s}  readout minus MER of the received signal"
                  f" {np.mean(received[key]):+.3f} dB (worst {max(received[key], key=abs):+.3f})")
    mild = target.get(("64qam", 20.0, "mild", "recommended, set 0"), [float("nan")])
    metrics.append(("eqm_mer_error_20db_two_path", max(abs(value) for value in mild)))

    # -------------------------------------------------------------------------
    # Per-carrier MER
    # -------------------------------------------------------------------------
    # measurement windows from the arm, restart and flush rules of the datasheet
    results = {}
    state, length, span = "idle", 0, []
    for record in records:
        if record.get("flush"):
            state, span = "idle", []
            results.pop("held", None)
        if record.get("arm", -1) >= 0:
            state, length, span = "armed", record["arm"], []
            results.pop("held", None)
        if state == "armed" and record["valid"]:
            state, span = "run", [record]
        elif state == "run" and not record["valid"]:
            state, span = "armed", []
        elif state == "run" and record.get("seq_break"):
            span = [record]
        elif state == "run":
            span.append(record)
        if state == "run" and len(span) == 2 ** length:
            results["held"] = (length, span)
            state = "idle"
        if record.get("read_carrier"):
            results[record["index"]] = results.get("held")
    carrier_worst = 0.0
    carrier_wait = 0
    checked = 0
    carrier_pulses = 0
    for reader in (record for record in records if record.get("read_carrier")):
        words = blocks.get(reader["seq"], {}).get("C", [])
        if len(words) != len(reader["types"]) + 5:
            fail(f"per-carrier result after symbol {reader['index']}: {len(words)} words read")
            continue
        if results[reader["index"]] is None:
            for address, value, waited in words:
                carrier_wait = max(carrier_wait, waited)
                if value != NOT_MEASURED:
                    fail(f"carrier {address} after symbol {reader['index']}: {value:#x} with no result held")
            print(f"  per-carrier read after symbol {reader['index']}: no result held")
            continue
        length, span = results[reader["index"]]
        carrier_pulses += 1
        last = span[-1]
        count = len(span[0]["types"])
        sums = np.zeros(count, dtype=np.int64)
        cells = np.zeros(count, dtype=np.int64)
        for record in span:
            model = per_symbol[record["index"]]
            data = record["types"] == CELL_DATA
            sums = np.minimum(sums + np.where(data, model["terms"], 0), CAR_SUM_MAX)
            cells += data
        const = span[0]["const"]
        # correction and bias switch as read, estimate noise of the first symbol's set
        correction = reader["corrections"][CONST_CODE[const]] + noise_db[span[0]["est_set"]]
        limit = BIAS_LIMIT if reader["decision"] else LOG_LIMIT
        for address, value, waited in words:
            carrier_wait = max(carrier_wait, waited)
            if address >= count or cells[address] == 0:
                if value != NOT_MEASURED:
                    fail(f"carrier {address} after symbol {last['index']}: {value:#x}, not measured expected")
                continue
            exact = db256(int(cells[address]) << 22, int(sums[address]))
            if reader["decision"]:
                options = [clamp_db(exact - bias_value + correction)
                           for bias_value in bias_candidates(bias, const, exact)]
            else:
                options = [clamp_db(exact + correction)]
            got = value & 0xFFFF
            got = got - 65536 if got >= 32768 else got
            error = min((got - option for option in options), key=abs)
            if value >> 16 != 0 or abs(error) > limit:
                fail(f"carrier {address} after symbol {last['index']}: {value:#x},"
                     f" model {', '.join(f'{option:.2f}' for option in options)}")
            carrier_worst = max(carrier_worst, abs(error))
            checked += 1
        pilot_cells = cells[(span[0]["types"] == CELL_SCATTERED)]
        print(f"  per-carrier L = {length} over symbols {span[0]['index']} to {last['index']}: "
              f"{int(np.sum(cells > 0))} carriers measured, "
              f"scattered-pilot carriers hold {sorted(set(pilot_cells.tolist()))} data cells")
    if checked == 0:
        fail("no per-carrier result checked")
    busy_reads = [row for block in blocks.values() for row in block["B"]]
    if not busy_reads:
        fail("no read while a per-carrier measurement ran")
    for address, value, waited in busy_reads:
        carrier_wait = max(carrier_wait, waited)
        if value != NOT_MEASURED:
            fail(f"carrier {address} read {value:#x} while the measurement ran")
    if carrier_wait > CARRIER_WAIT:
        fail(f"per-carrier bank answered after {carrier_wait} clocks")
    metrics.append(("eqm_carrier_worst_lsb", carrier_worst))
    metrics.append(("eqm_carrier_wait_clocks", carrier_wait))

    # -------------------------------------------------------------------------
    # Capture buffer
    # -------------------------------------------------------------------------
    capture_wait = 0
    captures = 0
    fill_margin = float("inf")
    fill_reads = 0
    for record in records:
        kind, stride, first = record.get("capture", (-1, 1, 0))
        if kind < 0 or record.get("ignored"):
            continue
        if kind == 2:
            values = [tuple(tap) for tap in setup["taps"][first::stride]]
        else:
            types = record["types"]
            model_z = {}
            data = np.flatnonzero(types == CELL_DATA)
            start = sum(int(np.sum(r["types"] == CELL_DATA)) for r in records[:record["index"]])
            for carrier, row in zip(data, eq[start:start + len(data)]):
                model_z[carrier] = (row[3], row[4])
            values = []
            for carrier in range(first, len(types), stride):
                if kind == 1:
                    values.append((int(record["h"][carrier].real), int(record["h"][carrier].imag)))
                elif carrier in model_z:
                    values.append(model_z[carrier])
        values = values[:CAPTURE_WORDS]
        expected = [((re & 0xFFFF) << 16) | (im & 0xFFFF) for re, im in values]
        expected += [0] * (CAPTURE_WORDS - len(expected))
        reader = next(later for later in records[record["index"]:] if later.get("read_capture"))
        words = blocks.get(reader["seq"], {}).get("P", [])
        if len(words) != CAPTURE_WORDS + 5:
            fail(f"capture kind {kind} at symbol {record['index']}: {len(words)} words read")
            continue
        mismatches = 0
        for address, value, waited in words:
            capture_wait = max(capture_wait, waited)
            want = expected[address] if address < CAPTURE_WORDS else 0
            if value != want:
                mismatches += 1
                if mismatches <= 3:
                    fail(f"capture kind {kind} word {address}: {value:#010x}, expected {want:#010x}")
        # fill time from the last beat of the source to capture_pulse
        beats = timing["T" if kind == 2 else "L"]
        beat = next((row for row in beats if row[0] == record["seq"]), None)
        pulse = next((row for row in timing["K"] if beat is not None and row[0] > beat[1]), None)
        if beat is None or pulse is None:
            fail(f"capture kind {kind} at symbol {record['index']}: no last beat or no pulse logged")
        else:
            elapsed = pulse[0] - beat[1]
            bus_reads = pulse[1] - beat[2]
            allowed = FILL_BASE - len(values) + bus_reads + (PIPELINE if kind != 2 else 0)
            fill_margin = min(fill_margin, allowed - elapsed)
            fill_reads = max(fill_reads, bus_reads)
            if elapsed > allowed:
                fail(f"capture kind {kind}: pulse {elapsed} clocks after the last beat, bound {allowed}")
            print(f"  capture kind {kind}: {len(values)} values, {mismatches} mismatches, pulse {elapsed}"
                  f" clocks after the last beat with {bus_reads} bus reads, bound {allowed}")
        captures += 1
    if captures != 3:
        fail(f"{captures} captures checked, 3 planned")
    if capture_wait > CAPTURE_WAIT:
        fail(f"capture bank answered after {capture_wait} clocks")
    metrics.append(("eqm_capture_wait_clocks", capture_wait))
    metrics.append(("eqm_capture_fill_margin_clocks", fill_margin))
    if fill_reads == 0:
        fail("no bus read of the capture buffer during a fill")

    pulses = status[-1][11]
    if pulses != carrier_pulses * 1000 + captures:
        fail(f"done pulses {pulses // 1000} per-carrier and {pulses % 1000} capture, "
             f"{carrier_pulses} and {captures} expected")

    for name, value in metrics:
        print(f"METRIC {name} {value:.3f}")
    for text in failures:
        print("FAIL", text)
    print("check", "failed" if failures else "passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
