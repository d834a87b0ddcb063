#!/usr/bin/env python3
# =============================================================================
# fading_trace.py : block boundaries against the model, symbol by symbol
# =============================================================================

import argparse
import os
import sys

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE)))
sys.path.insert(0, HERE)

import numpy as np  # noqa: E402

import fading_check  # noqa: E402
from model import rx, tx  # noqa: E402
from model.common import CELL_UNIT, K  # noqa: E402

SAMPLE_FULL = 32767
PATHS_SHOWN = 2
PATH_LEVEL_DB = 10.0
INTERP_GRID = 3
REQUEST_LAG = 3
TAP_GAP = 6
TIM_LEVEL_RESET = 16


# -----------------------------------------------------------------------------
# Streams by window
# -----------------------------------------------------------------------------
def read_streams(path):
    """Symbols of each tag as lists of int rows, keyed by the order of the
    latest window of the same seq, as fading_check numbers its windows."""
    seq_field = {"W": 3, "N": 4, "R": 4, "E": 6, "Q": 4}
    streams = {tag: {} for tag in seq_field}
    current = {tag: None for tag in seq_field}
    latest = {}
    windows = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            tag = fields[0]
            if tag == "F":
                current = {key: None for key in seq_field}
                continue
            if tag not in seq_field:
                continue
            values = [int(x) for x in fields[1:]]
            if values[0]:
                seq = values[seq_field[tag]]
                if tag == "W":
                    latest[seq] = windows
                    windows += 1
                order = latest.get(seq)
                current[tag] = None if order is None else []
                if order is not None:
                    streams[tag][order] = current[tag]
            if current[tag] is not None:
                current[tag].append(values)
    return streams


def read_profiles(path):
    """Impulse-response requests (I) and responses (P) as arrays keyed by the
    order of the window of their descriptor's seq, and each change of the
    extent (X) with the order of the latest window."""
    requests, responses, extents = {}, {}, []
    latest = {}
    windows = 0
    last_window = None
    current = {"I": None, "P": None}
    with open(path) as handle:
        for line in handle:
            tag = line[0]
            if tag == "F":
                current = {"I": None, "P": None}
                continue
            if tag == "W":
                fields = line.split()
                if fields[1] == "1":
                    latest[int(fields[4])] = windows
                    last_window = windows
                    windows += 1
                continue
            if tag == "X":
                fields = line.split()
                extents.append((last_window,) + tuple(int(x) for x in fields[1:5]))
                continue
            if tag not in current:
                continue
            fields = line.split()
            if fields[1] == "1":
                order = latest.get(int(fields[5]))
                current[tag] = None if order is None else {}
                if order is not None:
                    (requests if tag == "I" else responses)[order] = current[tag]
            if current[tag] is not None:
                current[tag][int(fields[2])] = complex(int(fields[3]), int(fields[4]))
    return requests, responses, extents


def column(rows, re, im):
    data = np.array(rows)
    return data[:, re] + 1j * data[:, im]


def db(value):
    return 10 * np.log10(max(value, 1e-30))


def fit_error_db(value, reference):
    """Error of value against one complex gain times reference, in dB of value."""
    gain = np.vdot(reference, value) / max(np.vdot(reference, reference).real, 1e-30)
    return db(np.sum(np.abs(value - gain * reference) ** 2) / np.sum(np.abs(value) ** 2)), gain


def paths(response, nu):
    """Delays (samples, -nu/2 to nu/2) of the strongest taps of a carrier
    response, PATH_LEVEL_DB apart from the peak at most."""
    spectrum = np.zeros(nu, dtype=complex)
    frequency = np.arange(response.size) - (response.size - 1) // 2
    spectrum[frequency % nu] = response
    profile = np.abs(np.fft.ifft(spectrum)) ** 2
    order = np.argsort(profile)[::-1]
    chosen = []
    for tap in order:
        if profile[tap] < profile[order[0]] * 10 ** (-PATH_LEVEL_DB / 10):
            break
        if all(min(abs(tap - other), nu - abs(tap - other)) > 8 for other in chosen):
            chosen.append(int(tap))
        if len(chosen) == PATHS_SHOWN:
            break
    return [tap - nu if tap >= nu // 2 else tap for tap in chosen]


# -----------------------------------------------------------------------------
# Trace
# -----------------------------------------------------------------------------
def trace(outdir, first_symbol, last_symbol):
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    receiver = rx.make_receiver(sidecar)
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    lead = sidecar.get("lead_samples", 0) or 0
    carriers = K[config.mode]
    frequency = np.arange(carriers) - (carriers - 1) // 2
    marks, _, _, gains, _ = fading_check.read_fading(os.path.join(outdir, "fading.txt"))
    boundary = os.path.join(outdir, "boundary.txt")
    windows = fading_check.read_boundary(boundary, nu)[0]
    streams = read_streams(boundary)

    # Model at the block's windows
    baseband = rx.if_to_baseband(samples, config.bandwidth)
    starts, symbol_of = fading_check.window_starts(baseband, windows, period, ng, lead)
    result = rx.decode_at_windows(receiver, fading_check.undo_tuner(samples, gains), starts, lead)
    row_of = {int(s): row for row, s in enumerate(result["symbols"])}
    built = tx.build_cells(config, int(result["symbols"][-1]) + 8)
    # Tuner steps are counted in ADC samples
    gain_samples = np.array([g[0] for g in gains])
    adc_per_sample = samples.size / baseband.size

    print("o_lock marks: " + ", ".join(f"{m[0]} {m[1]:.2f}" for m in marks))
    print("sym  seq  off  steps Wrms  Wfull match  fft_dB  R_dB  Rdelay Rgain  y=R  "
          "Eerr_blk Eerr_mdl  blk_paths     true_paths    mdl_paths   MER_blk MER_mdl")
    for order in sorted(symbol_of, key=lambda index: symbol_of[index]):
        symbol = symbol_of[order]
        if symbol < first_symbol or symbol > last_symbol:
            continue
        window_rows = streams["W"].get(order)
        if window_rows is None or len(window_rows) != nu:
            continue
        window = column(window_rows, 1, 2)
        full = int(np.count_nonzero((np.abs(window.real) >= SAMPLE_FULL)
                                    | (np.abs(window.imag) >= SAMPLE_FULL)))
        start = starts.get(symbol)
        offset = (start - (lead + symbol * period + ng)) if start is not None else 0
        symbol_start = (lead + symbol * period) * adc_per_sample
        steps = int(np.count_nonzero((gain_samples > symbol_start)
                                     & (gain_samples <= symbol_start + period * adc_per_sample)))
        match = 0.0
        if start is not None:
            reference = baseband[start:start + nu]
            match = abs(np.vdot(reference, window)) / (np.linalg.norm(reference)
                                                       * np.linalg.norm(window) + 1e-30)
        level = np.sqrt(np.mean(np.abs(window) ** 2))
        text = (f"{symbol:4d} {windows[order][0]:4d} {offset:4d} {steps:5d} {level:6.0f}"
                f" {full:5d} {match:5.3f}")

        # FFT against numpy on the same window
        bins = streams["N"].get(order)
        fft_db = np.nan
        if bins is not None and len(bins) == carriers:
            value = column(bins, 2, 3)
            fft_db, _ = fit_error_db(value, np.fft.fft(window)[frequency % nu])
        text += f" {fft_db:7.1f}"

        # Rotated cells against the model's cells, one gain and delay
        model_row = row_of.get(symbol)
        rotated = streams["R"].get(order)
        cells = built["cells"][symbol]
        rot_db = delay = level_db = np.nan
        if rotated is not None and len(rotated) == carriers and model_row is not None:
            value = column(rotated, 2, 3)
            model_cells = result["equalized"][model_row] * result["channel"][model_row]
            delay = fit_delay(value, model_cells, frequency, nu)
            shifted = model_cells * np.exp(2j * np.pi * frequency * delay / nu)
            rot_db, gain = fit_error_db(value, shifted)
            level_db = 20 * np.log10(abs(gain))
        text += f" {rot_db:6.1f} {delay:7.2f} {level_db:6.1f}"

        # Estimator: its y against R, its h against y over the cells sent
        estimate = streams["E"].get(order)
        est_db = model_db = np.nan
        block_paths = true_paths = model_paths = []
        same = "-"
        if estimate is not None and len(estimate) == carriers and estimate[0][7] == 1:
            y = column(estimate, 2, 3)
            h = column(estimate, 4, 5)
            if rotated is not None and len(rotated) == carriers:
                same = "yes" if np.array_equal(y, column(rotated, 2, 3)) else "no"
            truth = y / cells
            _, gain = fit_error_db(h, truth)
            est_db = db(np.sum(np.abs(h - gain * truth) ** 2) / np.sum(np.abs(gain * truth) ** 2))
            block_paths = paths(h, nu)
            true_paths = paths(truth, nu)
        if model_row is not None and result["valid"][model_row]:
            channel = result["channel"][model_row]
            truth = result["equalized"][model_row] * channel / cells
            model_db = db(np.sum(np.abs(channel - truth) ** 2) / np.sum(np.abs(truth) ** 2))
            model_paths = paths(channel, nu)
        text += (f"  {same:3s} {est_db:8.1f} {model_db:8.1f}  {str(block_paths):13s} "
                 f"{str(true_paths):13s} {str(model_paths):13s}")

        # Equalized cells against those sent
        equalized = streams["Q"].get(order)
        data = built["types"][symbol] == 0
        block_mer = model_mer = np.nan
        if equalized is not None and len(equalized) == int(np.count_nonzero(data)):
            z = column(equalized, 1, 2) / CELL_UNIT
            weight = np.array([r[3] for r in equalized], dtype=float) ** 2
            block_mer = db(np.sum(weight * np.abs(cells[data]) ** 2)
                           / np.sum(weight * np.abs(z - cells[data]) ** 2))
        if model_row is not None:
            model_mer = result["mer_symbol_db"][model_row]
        text += f" {block_mer:7.1f} {model_mer:7.1f}"
        print(text)


def tap_groups(power, period, threshold):
    """Delays (samples in the rotated frame, 0 to the period) and levels in dB
    against the peak of the runs of taps at or above threshold."""
    above = np.flatnonzero(power >= threshold)
    runs = []
    for tap in above:
        if runs and tap - runs[-1][-1] <= TAP_GAP:
            runs[-1].append(tap)
        else:
            runs.append([tap])
    if len(runs) > 1 and runs[0][0] == 0 and runs[-1][-1] == power.size - 1:
        runs[0] = runs.pop() + runs[0]
    peak = power.max()
    groups = []
    for run in runs:
        tap = run[int(np.argmax(power[run]))]
        groups.append(f"{tap * period / power.size:.0f}:{db(power[tap] / peak):.0f}")
    return " ".join(groups)


# -----------------------------------------------------------------------------
# Profiles
# -----------------------------------------------------------------------------
def trace_profiles(outdir, first_symbol, last_symbol, level):
    """The estimator's requests against the model's time interpolation, and
    the taps of each impulse response at or above the level of the previous
    response's peak (tracking datasheet, section 6.3) and of its own."""
    samples, sidecar = rx.read_capture(os.path.join(outdir, "adc.bin"))
    config = rx.config_from_sidecar(sidecar)
    receiver = rx.make_receiver(sidecar)
    nu, ng, period = receiver.nu, receiver.ng, receiver.period
    lead = sidecar.get("lead_samples", 0) or 0
    carriers = K[config.mode]
    _, _, _, gains, _ = fading_check.read_fading(os.path.join(outdir, "fading.txt"))
    boundary = os.path.join(outdir, "boundary.txt")
    windows = fading_check.read_boundary(boundary, nu)[0]
    requests, responses, extents = read_profiles(boundary)
    baseband = rx.if_to_baseband(samples, config.bandwidth)
    starts, symbol_of = fading_check.window_starts(baseband, windows, period, ng, lead)
    result = rx.decode_at_windows(receiver, fading_check.undo_tuner(samples, gains), starts, lead)
    symbols = result["symbols"]
    row_of = {int(s): row for row, s in enumerate(symbols)}

    # The model's linear time interpolation on the pilot grid
    cells = result["equalized"] * result["channel"]
    grid = np.arange(0, carriers, INTERP_GRID)
    grid_frequency = grid - (carriers - 1) // 2
    interpolated = np.zeros((symbols.size, grid.size), dtype=complex)
    for index, carrier in enumerate(grid):
        owners = np.flatnonzero((carrier - INTERP_GRID * (symbols % 4)) % 12 == 0)
        values = cells[owners, carrier] / receiver.reference[carrier]
        rows = np.arange(symbols.size)
        interpolated[:, index] = (np.interp(rows, owners, values.real)
                                  + 1j * np.interp(rows, owners, values.imag))

    print("extent changes (symbol of the latest window, valid, centre, span, shift): " + ", ".join(
        f"{symbol_of.get(order)} {valid} {centre} {span} {shift}"
        for order, valid, centre, span, shift in extents
        if symbol_of.get(order) is not None and first_symbol <= symbol_of[order] <= last_symbol))
    print("sym    t  req_dB  delay  peak_dB  rise  taps_previous_level       taps_own_level")
    previous = None
    for order in sorted(responses, key=lambda index: symbol_of.get(index, -1)):
        symbol = symbol_of.get(order)
        response = responses[order]
        power = np.array([abs(response.get(tap, 0)) ** 2 for tap in range(max(response) + 1)])
        peak = power.max()
        if symbol is None or symbol < first_symbol or symbol > last_symbol:
            previous = peak
            continue

        # Request of symbol t = s - 3 against the model, one gain and one delay
        request = requests.get(order)
        target = symbol - REQUEST_LAG
        request_db = delay = np.nan
        if request is not None and len(request) == grid.size and target in row_of:
            value = np.array([request[address] for address in range(grid.size)])
            model = interpolated[row_of[target]]
            delay = fit_delay(value, model, grid_frequency, nu)
            delay = (delay + nu / (2 * INTERP_GRID)) % (nu / INTERP_GRID) - nu / (2 * INTERP_GRID)
            request_db, _ = fit_error_db(value, model * np.exp(2j * np.pi * grid_frequency
                                                               * delay / nu))
        rise = np.nan if previous is None else db(peak / previous)
        reference = peak if previous is None else previous
        print(f"{symbol:4d} {target:4d} {request_db:7.1f} {delay:6.1f} {db(peak):8.1f} {rise:5.1f}  "
              f"{tap_groups(power, nu / INTERP_GRID, level * reference):24s}"
              f"{tap_groups(power, nu / INTERP_GRID, level * peak)}")
        previous = peak


def fit_delay(value, reference, frequency, nu):
    """Delay d that best turns reference into value, exp(j2 pi f d / nu)."""
    ratio = value * np.conj(reference)
    pad = 16
    spectrum = np.zeros(nu * pad, dtype=complex)
    np.add.at(spectrum, frequency % (nu * pad), ratio)
    delay = int(np.argmax(np.abs(np.fft.fft(spectrum)))) / pad
    return delay - nu if delay > nu / 2 else delay


def main():
    parser = argparse.ArgumentParser(
        description="Boundary streams of a recorded fading run against the model, by symbol")
    parser.add_argument("outdir")
    parser.add_argument("--first", type=int, default=0, help="first transmitted symbol shown")
    parser.add_argument("--last", type=int, default=1 << 30, help="last transmitted symbol shown")
    parser.add_argument("--profiles", action="store_true",
                        help="the impulse-response requests and responses instead")
    parser.add_argument("--level", type=int, default=TIM_LEVEL_RESET,
                        help="TIM_CFG.level of the run, 1/256 of the peak")
    args = parser.parse_args()
    if args.profiles:
        trace_profiles(args.outdir, args.first, args.last, args.level / 256.0)
    else:
        trace(args.outdir, args.first, args.last)
    return 0


if __name__ == "__main__":
    sys.exit(main())
